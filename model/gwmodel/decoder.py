# ============================================================================
# decoder.py : decode job as the block runs it
# ============================================================================

import numpy as np

from . import construct
from . import params as prm
from . import ratematch
from . import scl


def segment_llrs(job_type, llr_mem, a, e):
    params = prm.code_params(job_type, a, e)
    llr_mem = np.asarray(llr_mem, dtype=np.int64)
    e_seg = params["e_seg"]
    if params["segmented"]:
        return params, [llr_mem[:e_seg], llr_mem[e_seg:2 * e_seg]]
    return params, [llr_mem[:e]]


def recover_segment(params, llr_mem, llr_shift=0, arrival="memory"):
    return ratematch.recover(llr_mem, params["n_log2"], params["rm_mode"], params["uplink"],
                             llr_shift, arrival=arrival)


# ----------------------------------------------------------------------------
# Attempts of an adaptive job
# ----------------------------------------------------------------------------

def decode_attempts(code, y, list_size, rntis=(), widths=scl.FIXED, first_list=0):
    """Segment result of the last attempt, with its list size, index and finish."""
    sizes = prm.attempt_lists(first_list, list_size)
    for attempt, size in enumerate(sizes, start=1):
        result, _ = scl.decode_segment(code, y, size, tuple(rntis), widths)
        if result["status"] == prm.ST_OK:
            break
    result["first_list"] = first_list
    result["list_used"] = size
    result["attempt"] = attempt
    result["attempt_count"] = len(sizes)
    result["finish"] = prm.finish_offset(code.cycles, attempt)
    result["worst"] = prm.attempt_cycles(code.cycles, len(sizes))
    return result


# ----------------------------------------------------------------------------
# Whole job
# ----------------------------------------------------------------------------

def decode(job_type, llr_mem, a, e, list_size, rntis=(), llr_shift=0,
           shortcuts=construct.SHORTCUTS_ALL, widths=scl.FIXED, lanes=construct.LANES,
           fork=construct.COST_FORK, first_list=0, known_mask=0, known_value=0):
    if known_mask >> a:
        raise ValueError("known mask {:#x} beyond A = {}, the block gives INVALID".format(known_mask, a))
    params, pieces = segment_llrs(job_type, llr_mem, a, e)
    flags = tuple(bool(flag) for flag in shortcuts)

    results = []
    for seg2, piece in enumerate(pieces):
        known = prm.known_of_segment(params, known_mask, known_value, bool(seg2), job_type)
        code = construct.build(job_type, a, e, flags, lanes, fork, *known)
        y = recover_segment(params, piece, llr_shift)
        results.append(decode_attempts(code, y, list_size, rntis, widths, first_list))

    first = results[0]
    out = {
        "status":        first["status"],
        "rnti_idx":      first["rnti_idx"],
        "metric":        first["metric"],
        "gap":           first["gap"],
        "cycles":        first["cycles"],
        "payload":       first["payload"],
        "list_used":     first["list_used"],
        "attempt":       first["attempt"],
        "attempt_count": first["attempt_count"],
        "finish":        first["finish"],
        "worst":         first["worst"],
        "mismatches":    first["mismatches"],
        "segments":      results,
    }
    if params["segmented"]:
        second = results[1]
        out["status"] = prm.ST_OK if all(r["status"] == prm.ST_OK for r in results) else prm.ST_CRC_FAIL
        out["payload"] = np.concatenate([first["payload"][params["filler"]:], second["payload"]])
        out["metric2"] = second["metric"]
        out["gap2"] = second["gap"]
        out["cycles2"] = second["cycles"]
        out["list_used2"] = second["list_used"]
        out["attempt2"] = second["attempt"]
        out["finish2"] = second["finish"]
        out["worst2"] = second["worst"]
        out["mismatches2"] = second["mismatches"]
    return out


def decode_adaptive(job_type, llr_mem, a, e, list_size, first_list, **options):
    return decode(job_type, llr_mem, a, e, list_size, first_list=first_list, **options)


def decode_cycles(job_type, a, e, shortcuts=construct.SHORTCUTS_ALL, lanes=construct.LANES,
                  fork=construct.COST_FORK, known_mask=0, known_value=0, seg2=False):
    known = prm.known_of_segment(prm.code_params(job_type, a, e), known_mask, known_value, seg2, job_type)
    return construct.build(job_type, a, e, tuple(bool(flag) for flag in shortcuts), lanes, fork, *known).cycles
