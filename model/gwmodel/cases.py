# ============================================================================
# cases.py : case files for the core, construction and recovery testbenches
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

from . import construct as con
from . import decoder
from . import encoder
from . import params as prm
from . import ratematch
from . import scl
from . import tables


def case_build(name, list_sizes):
    build = prm.BUILDS[name]
    return {
        "types":      build["decode"],
        "n_log2":     tuple(range(prm.N_MIN_LOG2, build["n_max_dec"] + 1)),
        "lanes":      build["lanes"],
        "list_max":   build["list_max"],
        "fork":       build["fork"],
        "cores":      build["cores"],
        "list_sizes": list_sizes,
    }


# default list sizes drawn per build
BUILDS = {
    "handset":   case_build("handset", (1, 2, 4, 8)),
    "smallcell": case_build("smallcell", (1, 2, 4, 8)),
    "l16":       case_build("l16", tuple(range(1, 17))),
    "layout":    case_build("layout", (1, 2)),
}

# all: CTRL bits 1 to 3, spc: bits 1 to 4, spc_random: bit 4 and random bits 1 to 3
SHORTCUT_MODES = ("none", "all", "random", "spc", "spc_random")

# Known payload bits of a core job. first, middle and last take the payload
# bit at that place among the information leaves in decode order, ends takes
# all three, all takes a_0 to a_31 and random a random mask. some gives a
# random nonempty mask to about one random job in four.
KNOWN_MODES = ("none", "first", "middle", "last", "ends", "all", "random", "mixed")
KNOWN_SOME = "some"
KNOWN_SHARE = 0.25

# second seed word of the stream behind --known some
KNOWN_STREAM = 0x6B62


# ----------------------------------------------------------------------------
# Formatting
# ----------------------------------------------------------------------------

def hex_width(value, bits):
    mask = (1 << bits) - 1
    return format(int(value) & mask, "0{}x".format(-(-bits // 4)))


def bits_hex(bits):
    value = 0
    for index, bit in enumerate(bits):
        value |= int(bit) << index
    return hex_width(value, max(4, len(bits))) if len(bits) else "0"


def pack_group(values, width=6):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


# ----------------------------------------------------------------------------
# Random jobs
# ----------------------------------------------------------------------------

def random_job(rng, build, n_choices, tries=4000):
    """(job_type, a, e) of a valid decode job whose N is one of n_choices."""
    types = BUILDS[build]["types"]
    for _ in range(tries):
        n_log2 = int(rng.choice(n_choices))
        job_type = int(rng.choice(types))
        if job_type == prm.DEC_PBCH:
            a, e = 32, 864
        elif job_type == prm.DEC_DCI:
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, max(a + 25, 4 << n_log2)))
        else:
            top = min(1706, (1 << n_log2) - 3)
            a = int(np.exp(rng.uniform(np.log(12), np.log(max(13, top)))))
            e = int(rng.integers(a, (6 << n_log2) if rng.random() < 0.2 else (2 << n_log2) + 1))
        e = min(e, prm.E_MAX)
        if not prm.fields_ok(job_type, a, e, build=build):
            continue
        if prm.code_params(job_type, a, e)["n_log2"] == n_log2:
            return job_type, a, e
    return None


def case_cores(opts):
    """Core of each construction or recovery case, called with the 0/1 draw of the case stream."""
    cores = BUILDS[opts.build]["cores"]
    if cores <= 2:
        return lambda drawn: drawn

    # A three-core build takes its cores from a stream of its own, so the
    # jobs, addresses and LLRs stay those of the case stream. Each run of
    # three cases visits every core once in a random order.
    spread = np.random.default_rng((opts.seed, cores))
    order = []

    def core_of(_drawn):
        if not order:
            order.extend(int(core) for core in spread.permutation(cores))
        return order.pop(0)

    return core_of


def shortcut_flags(rng, mode):
    if mode == "none":
        return con.SHORTCUTS_NONE
    if mode == "all":
        return con.SHORTCUTS_ALL
    if mode == "spc":
        return con.SHORTCUTS_SPC
    return tuple(bool(flag) for flag in rng.integers(0, 2, 3)) + (mode == "spc_random",)


def channel_memory(rng, coded, snr_db, scale):
    """BPSK over AWGN, LLRs scaled and rounded into signed bytes."""
    sigma = 10.0 ** (-snr_db / 20.0) / np.sqrt(2.0)
    received = 1.0 - 2.0 * coded + sigma * rng.standard_normal(len(coded))
    llr = 2.0 * received / (sigma * sigma)
    return np.clip(np.round(llr * scale), -128, 127).astype(np.int64)


# ----------------------------------------------------------------------------
# Core cases
# ----------------------------------------------------------------------------

def draw_first_list(rng, list_size, first_lists):
    """First list size of an adaptive job, 0 (fixed list) for about one job in eight."""
    allowed = [size for size in first_lists if size < list_size]
    if not allowed or rng.random() < 0.125:
        return 0
    return int(rng.choice(allowed))


def known_positions(code, seg2):
    """Payload index of every known-capable information leaf of the segment, in decode order."""
    if seg2:
        return []
    filler = int(code.params["filler"])
    positions = []
    for leaf in code.info_positions:
        crc_bit = int(code.leaf_crc[leaf])
        if filler <= crc_bit < code.a_seg and crc_bit - filler < prm.KNOWN_W:
            positions.append(crc_bit - filler)
    return positions


def known_words(rng, mode, wrong, code, payload, seg2):
    """Descriptor words 10 and 11 (mask and value) of one job."""
    if mode == "mixed":
        mode = str(rng.choice(KNOWN_MODES[1:-1]))
    positions = known_positions(code, seg2)
    width = min(code.a, prm.KNOWN_W)
    if mode == "all":
        chosen = range(width)
    elif mode in ("random", KNOWN_SOME):
        density = rng.uniform(0.05, 1.0)
        chosen = [index for index in range(width) if rng.random() < density]
        if mode == KNOWN_SOME and not chosen:
            chosen = [int(rng.integers(0, width))]
    elif not positions:
        chosen = []
    elif mode == "first":
        chosen = positions[:1]
    elif mode == "middle":
        chosen = positions[len(positions) // 2:len(positions) // 2 + 1]
    elif mode == "last":
        chosen = positions[-1:]
    else:
        chosen = sorted({positions[0], positions[len(positions) // 2], positions[-1]})
    mask = 0
    value = 0
    for index in chosen:
        mask |= 1 << index
        bit = int(payload[index]) ^ int(rng.random() < wrong)
        value |= bit << index

    # value bits outside the mask are ignored
    value |= int(rng.integers(0, 1 << prm.KNOWN_W)) & ~mask & ((1 << prm.KNOWN_W) - 1)
    return mask, value


def core_job(rng, build, n_choices, list_sizes, shortcut_mode, directed=None, first_lists=None,
             first_list=None, snr_span=None, known=("none", 0.0), a_range=None, known_rng=None):
    choice = random_job(rng, build, n_choices)
    if a_range:
        for _ in range(200):
            if choice is None or a_range[0] <= choice[1] <= a_range[1]:
                break
            choice = random_job(rng, build, n_choices)
        else:
            return None
    if choice is None:
        return None
    job_type, a, e = choice
    flags = shortcut_flags(rng, shortcut_mode)
    list_size = int(rng.choice(list_sizes))
    if first_list is None:
        first_list = draw_first_list(rng, list_size, first_lists) if first_lists else 0
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, flags, BUILDS[build]["lanes"], BUILDS[build]["fork"])

    # RNTI list, the transmitted one sometimes absent
    rntis = ()
    rnti = 0
    if job_type == prm.DEC_DCI:
        count = int(rng.integers(1, 5))
        rntis = tuple(int(value) for value in rng.integers(0, 1 << 16, count))
        rnti = rntis[int(rng.integers(0, count))] if rng.random() < 0.8 else int(rng.integers(0, 1 << 16))

    payload = rng.integers(0, 2, a)
    coded = encoder.encode(job_type, payload, e, rnti)
    segment = int(rng.integers(0, 2)) if params["segmented"] else 0
    e_seg = params["e_seg"]
    coded = coded[segment * e_seg:(segment + 1) * e_seg]

    # The share of masked jobs draws from a stream of its own, so the other
    # jobs stay exactly those of a run without known bits. The zero,
    # saturated and tie jobs keep a zero mask.
    mode, wrong = known
    draw = rng
    if mode == KNOWN_SOME:
        draw = known_rng
        if draw.random() >= KNOWN_SHARE or directed not in (None, "noise"):
            mode = "none"

    # Segment 2 of a segmented job has no known bits, so most known jobs
    # take segment 1.
    known_mask = known_value = 0
    if mode != "none":
        if segment and draw.random() < 0.75:
            segment = 0
            coded = encoder.encode(job_type, payload, e, rnti)[:e_seg]
        known_mask, known_value = known_words(draw, mode, wrong, code, payload, segment == 1)
        segment_bits = prm.known_of_segment(params, known_mask, known_value, segment == 1, job_type)
        code = con.build(job_type, a, e, flags, BUILDS[build]["lanes"], BUILDS[build]["fork"], *segment_bits)

    shift = int(rng.integers(0, 3))
    if directed == "zero":
        memory = np.zeros(e_seg, dtype=np.int64)
    elif directed == "saturated":
        memory = np.where(coded == 1, -128, 127) * np.where(rng.random(e_seg) < 0.1, -1, 1)
    elif directed == "ties":
        memory = rng.integers(-1, 2, e_seg) << shift
    elif directed == "noise":
        spread = rng.uniform(4.0, 32.0)
        memory = np.clip(np.round(rng.normal(0.0, spread, e_seg)), -128, 127).astype(np.int64)
    else:
        rate = params["k"] / e_seg
        if snr_span is None:
            snr_span = (0.0, 3.0 if first_lists else 5.0)
        snr_db = 10 * np.log10(rate) + rng.uniform(*snr_span)
        memory = channel_memory(rng, coded, snr_db, rng.uniform(1.0, 4.0) * (1 << shift))

    y = decoder.recover_segment(params, memory, shift)
    result = decoder.decode_attempts(code, y, list_size, rntis, scl.FIXED, first_list)
    return {
        "code": code, "list": list_size, "rntis": rntis, "y": y, "result": result,
        "directed": directed, "known_mask": known_mask, "known_value": known_value,
    }


# L and node alphas of design review SR-SPC-2, then its tie case
SR_SPC2 = ((1, (1, 3, 4, -2)), (2, (1, 5, 6, 2)), (4, (1, 2, 3, 5)), (1, (-6, 4, 4, 8)))


def tie_jobs(build, list_sizes):
    """Two-leaf Rate-1 node over leaves 2 and 3 entered with the DR-1 alphas.

    The leaf pattern is not a 3GPP one: leaves 0 and 1 are frozen and 2 and 3
    carry information, so node N/2 + 1 is a Rate-1 node that holds payload
    bits. Node N/4 then sees the F of each residue class mod 4 of y, which
    sets alpha of the Rate-1 node to (0, -3) or (3, 3).
    """
    job_type, a, n_log2 = (prm.DEC_DCI, 12, 6) if build == "handset" else (prm.DEC_UCI, 20, 6)
    n_size = 1 << n_log2
    params = prm.code_params(job_type, a, n_size)
    usable = [index for index in tables.reliability(n_size) if index >= 4]
    leaf = np.full(n_size, con.LEAF_FROZEN, dtype=np.int64)
    leaf[usable[len(usable) - (params["k"] - 2):]] = con.LEAF_INFO
    leaf[2:4] = con.LEAF_INFO
    rntis = (0x0001,) if job_type == prm.DEC_DCI else ()
    residue = np.arange(n_size) % 4

    jobs = []
    for list_size in (1, 2):
        if list_size not in list_sizes:
            continue
        y = np.zeros(n_size, dtype=np.int64)
        if list_size == 1:
            y[residue == 1] = 3
            y[1] = -3
        else:
            y[residue <= 1] = 3
        for flags in (con.SHORTCUTS_ALL, con.SHORTCUTS_NONE):
            code = con.Code(job_type, a, n_size, flags, leaf, BUILDS[build]["lanes"], BUILDS[build]["fork"])
            result = decoder.decode_attempts(code, y, list_size, rntis, scl.FIXED)
            jobs.append({"code": code, "list": list_size, "rntis": rntis, "y": y, "result": result,
                         "directed": "dr1"})
    return jobs


def spc_jobs(build, list_sizes):
    """SPC node of leaves 0 to 3 entered with the design review SR-SPC-2 alphas and its tie.

    Leaf 0 is frozen and leaves 1 to 3 carry information, which is not a
    3GPP pattern, so node N/4 is an SPC node. It sees the F of each residue
    class mod 4 of y: every LLR of class j has magnitude abs(alpha_j) and
    only the first carries its sign.
    """
    job_type, a, n_log2 = (prm.DEC_DCI, 12, 6) if build == "handset" else (prm.DEC_UCI, 20, 6)
    n_size = 1 << n_log2
    params = prm.code_params(job_type, a, n_size)
    usable = [index for index in tables.reliability(n_size) if index >= 4]
    leaf = np.full(n_size, con.LEAF_FROZEN, dtype=np.int64)
    leaf[usable[len(usable) - (params["k"] - 3):]] = con.LEAF_INFO
    leaf[1:4] = con.LEAF_INFO
    rntis = (0x0001,) if job_type == prm.DEC_DCI else ()

    jobs = []
    for list_size, alpha in SR_SPC2:
        if list_size not in list_sizes:
            continue
        y = np.abs(np.array(alpha, dtype=np.int64))[np.arange(n_size) % 4]
        y[:4] = alpha
        for flags in (con.SHORTCUTS_SPC, con.SHORTCUTS_NONE):
            code = con.Code(job_type, a, n_size, flags, leaf, BUILDS[build]["lanes"], BUILDS[build]["fork"])
            result = decoder.decode_attempts(code, y, list_size, rntis, scl.FIXED)
            jobs.append({"code": code, "list": list_size, "rntis": rntis, "y": y, "result": result,
                         "directed": "sr_spc2"})
    return jobs


def dci_spc_jobs(rng, list_sizes):
    """DCI of design review SR-SPC-1 (A = 140, E = 864) with SPC on."""
    a, e, rnti = 140, 864, 0x4A3B
    params = prm.code_params(prm.DEC_DCI, a, e)
    code = con.build(prm.DEC_DCI, a, e, con.SHORTCUTS_SPC)
    jobs = []
    for list_size, snr_db in ((1, 30.0), (max(list_sizes), 30.0), (max(list_sizes), 0.0), (min(list_sizes), 1.0)):
        payload = rng.integers(0, 2, a)
        coded = encoder.encode(prm.DEC_DCI, payload, e, rnti)
        y = decoder.recover_segment(params, channel_memory(rng, coded, snr_db, 2.0))
        result = decoder.decode_attempts(code, y, list_size, (rnti,), scl.FIXED)
        jobs.append({"code": code, "list": list_size, "rntis": (rnti,), "y": y, "result": result,
                     "directed": "sr_spc1"})
    return jobs


def write_core(handle, index, job, rng, adaptive=False):
    code = job["code"]
    result = job["result"]
    rntis = list(job["rntis"]) + [0] * (4 - len(job["rntis"]))
    lines = [
        "job {}".format(index),
        "slot {} half {} list {} rnti {} {}".format(
            index % 2, int(rng.integers(0, 2)), job["list"], len(job["rntis"]),
            " ".join(hex_width(value, 16) for value in rntis)),
    ]
    for mem, address, data in code.slot_writes():
        lines.append("wr {} {} {}".format(mem, address, hex_width(data, con.SLOT_WR_BITS)))
    for group in range(code.n_size // 8):
        lines.append("llr {} {}".format(group, hex_width(pack_group(job["y"][8 * group:8 * group + 8]), 48)))
    lines.append("expect {} {} {} {} {} {}".format(
        result["status"], result["rnti_idx"], hex_width(result["metric"], 20),
        hex_width(result["gap"], 16), result["finish"] if adaptive else result["cycles"], code.a_seg))
    if adaptive:
        lines.append("adaptive {} {} {} {} {}".format(
            result["first_list"], result["list_used"], result["attempt"], result["attempt_count"],
            result["cycles"]))
    lines.append("known {} {} {}".format(
        hex_width(job.get("known_mask", 0), prm.KNOWN_W), hex_width(job.get("known_value", 0), prm.KNOWN_W),
        result["mismatches"]))
    lines.append("payload {}".format(bits_hex(result["payload"])))
    lines.append("end")
    handle.write("\n".join(lines) + "\n")


def generate_core(opts, rng, handle):
    if opts.sequence:
        return generate_sequence(opts, rng, handle)
    adaptive = bool(opts.first_lists)
    count = 0
    drawn = set()
    if opts.count >= 16 and 6 in opts.n_log2:
        for job in tie_jobs(opts.build, opts.list_sizes):
            write_core(handle, count, job, rng, adaptive)
            drawn.add(job["list"])
            count += 1
    if opts.shortcuts in ("spc", "spc_random") and opts.count >= 16:
        jobs = spc_jobs(opts.build, opts.list_sizes) if 6 in opts.n_log2 else []
        if opts.build == "handset" and 9 in opts.n_log2:
            jobs += dci_spc_jobs(rng, opts.list_sizes)
        for job in jobs:
            write_core(handle, count, job, rng, adaptive)
            drawn.add(job["list"])
            count += 1
    directed = ["zero", "saturated", "ties", "ties"]
    attempts = 0
    while count < opts.count and attempts < 20 * opts.count + 20:
        attempts += 1
        kind = directed[attempts - 1] if opts.count >= 8 and attempts <= len(directed) else None

        # The last jobs take the list sizes not drawn yet, so that a set of
        # at least as many jobs as sizes holds every size at any seed.
        missing = [size for size in opts.list_sizes if size not in drawn]
        list_sizes = missing if opts.count - count <= len(missing) else opts.list_sizes
        job = core_job(rng, opts.build, opts.n_log2, list_sizes, opts.shortcuts, kind, opts.first_lists,
                       known=(opts.known, opts.known_wrong), a_range=opts.a_range, known_rng=opts.known_rng)
        if job is None:
            continue

        # keep more of the rare jobs that pass at a later attempt
        result = job["result"]
        if adaptive and kind is None and result["attempt_count"] > 1:
            passed = result["status"] == prm.ST_OK
            if passed and result["attempt"] == 1 and rng.random() < 0.6:
                continue
            if not passed and rng.random() < 0.5:
                continue
        write_core(handle, count, job, rng, adaptive)
        drawn.add(job["list"])
        count += 1
    return count


# ----------------------------------------------------------------------------
# Fixed job sequences
# ----------------------------------------------------------------------------

# channel: any outcome, noise: no codeword and every attempt fails,
# late: an adaptive job that passes after its first attempt
SEQUENCE_KINDS = ("channel", "noise", "late")

# SNR above the rate of the code, in dB, and draws per sequence entry
SEQUENCE_SNR = {"channel": (0.0, 5.0), "late": (-0.5, 1.5)}
SEQUENCE_TRIES = 4000


def sequence_entry(text):
    """(L, L_1, kind) of one sequence entry such as 8, 2:noise or 8/1:late."""
    head, _, kind = text.partition(":")
    size, _, first = head.partition("/")
    entry = (int(size), int(first or 0), kind or "channel")
    if entry[2] not in SEQUENCE_KINDS or (entry[2] == "late" and not entry[1]):
        raise argparse.ArgumentTypeError("bad sequence entry {}".format(text))
    return entry


def sequence_list(text):
    return tuple(sequence_entry(item) for item in text.split(",") if item)


def attempt_state(job, size):
    """Decoder state at the end of the attempt of a job at list size size."""
    _, state = scl.decode_segment(job["code"], job["y"], size, job["rntis"])
    return state


def leaves_dirty(state, low):
    """Every slot from low up is finite with a nonzero syndrome."""
    high = slice(low, state.size)
    return not state.inf[high].any() and bool((state.syndrome[high] != 0).all())


def stale_select(current, earlier, rntis):
    """Selection of current with the slots of earlier above its list size taken in.

    This is the record of a core that keeps the slots of the job before and
    lets selection see them.
    """
    low = current.size
    merged = scl.ListDecoder.__new__(scl.ListDecoder)
    merged.__dict__.update(current.__dict__)
    merged.size = earlier.size
    merged.pm = np.concatenate([current.pm, earlier.pm[low:]])
    merged.inf = np.concatenate([current.inf, earlier.inf[low:]])
    merged.syndrome = np.concatenate([current.syndrome, earlier.syndrome[low:]])
    merged.mismatches = np.concatenate([current.mismatches, earlier.mismatches[low:]])
    stale_u = np.zeros((earlier.size - low, current.u.shape[1]), dtype=current.u.dtype)
    width = min(current.u.shape[1], earlier.u.shape[1])
    stale_u[:, :width] = earlier.u[low:, :width]
    merged.u = np.concatenate([current.u, stale_u])
    return merged.select(rntis)


def same_record(one, other):
    keys = ("status", "rnti_idx", "metric", "gap")
    return all(one[key] == other[key] for key in keys) and np.array_equal(one["payload"], other["payload"])


def kind_met(result, kind):
    if kind == "noise":
        return result["status"] == prm.ST_CRC_FAIL
    if kind == "late":
        return result["status"] == prm.ST_OK and result["attempt"] > 1
    return True


def sequence_job(rng, opts, entry, following, earlier):
    """One job of a sequence that meets its kind and exposes the slots left by earlier.

    A job followed by one of a smaller first list size must leave every slot
    from that size up finite with a nonzero syndrome. A job that starts below
    the last list size of earlier must get a different record when selection
    also sees the slots of earlier above its own first list size.
    """
    size, first, kind = entry
    n_choices = (max(opts.n_log2),)
    for _ in range(SEQUENCE_TRIES):
        job = core_job(rng, opts.build, n_choices, (size,), opts.shortcuts, "noise" if kind == "noise" else None,
                       first_list=first, snr_span=SEQUENCE_SNR.get(kind), known=(opts.known, opts.known_wrong),
                       known_rng=opts.known_rng)
        if job is None or job["code"].cycles < opts.min_cycles or not kind_met(job["result"], kind):
            continue
        used = job["result"]["list_used"]
        start = first or size
        if following is not None and following < used and not leaves_dirty(attempt_state(job, used), following):
            continue
        if earlier is not None and start < earlier.size:
            current = attempt_state(job, start)
            if same_record(current.select(job["rntis"]), stale_select(current, earlier, job["rntis"])):
                continue
        return job
    return None


def generate_sequence(opts, rng, handle):
    entries = opts.sequence * opts.repeat
    earlier = None
    exposed = 0
    for index, entry in enumerate(entries):
        following = None
        if index + 1 < len(entries):
            following = entries[index + 1][1] or entries[index + 1][0]
        job = sequence_job(rng, opts, entry, following, earlier)
        if job is None:
            print("no job for sequence entry {} of {} in {} draws".format(index, entry, SEQUENCE_TRIES))
            return index
        if earlier is not None and (entry[1] or entry[0]) < earlier.size:
            exposed += 1
        write_core(handle, index, job, rng, adaptive=True)
        earlier = attempt_state(job, job["result"]["list_used"])
    print("{} of {} jobs start below the list size of the job before".format(exposed, len(entries)))
    return len(entries)


# ----------------------------------------------------------------------------
# Construction cases
# ----------------------------------------------------------------------------

def generate_construct(opts, rng, handle):
    core_of = case_cores(opts)
    count = 0
    attempts = 0
    while count < opts.count and attempts < 20 * opts.count + 20:
        attempts += 1
        choice = random_job(rng, opts.build, opts.n_log2)
        if choice is None:
            continue
        job_type, a, e = choice
        flags = shortcut_flags(rng, opts.shortcuts)

        # Known bits over a_0 to a_31, drawn only when asked for so that the
        # case stream of the other modes stays as it was. A quarter of the
        # random jobs keep a zero mask between the others.
        known = ()
        if opts.known != "none":
            payload = (1 << min(a, prm.KNOWN_W)) - 1
            if opts.known == "all":
                mask = payload
            elif rng.random() < 0.25:
                mask = 0
            else:
                mask = int(rng.integers(0, 1 << 32, dtype=np.uint64)) & payload
                mask &= int(rng.integers(0, 1 << 32, dtype=np.uint64)) if rng.random() < 0.5 else payload
            value = int(rng.integers(0, 1 << 32, dtype=np.uint64))
            known = prm.known_of_segment(prm.code_params(job_type, a, e), mask, value, False, job_type)
        code = con.build(job_type, a, e, flags, BUILDS[opts.build]["lanes"], BUILDS[opts.build]["fork"],
                         *known)
        core = core_of(int(rng.integers(0, 2)))
        slot = int(rng.integers(0, 2))
        fields = [core, slot, job_type, a, e] + [int(flag) for flag in flags]
        fields += [format(word, "x") for word in known]
        lines = ["case {}".format(count), "req " + " ".join(str(field) for field in fields)]
        for mem, address, data in code.slot_writes():
            lines.append("wr {} {} {}".format(mem, address, hex_width(data, con.SLOT_WR_BITS)))
        lines.append("cycles {}".format(code.cycles))
        lines.append("end")
        handle.write("\n".join(lines) + "\n")
        count += 1
    return count


# ----------------------------------------------------------------------------
# Recovery cases
# ----------------------------------------------------------------------------

def generate_recovery(opts, rng, handle):
    core_of = case_cores(opts)
    count = 0
    attempts = 0
    while count < opts.count and attempts < 20 * opts.count + 20:
        attempts += 1
        choice = random_job(rng, opts.build, opts.n_log2)
        if choice is None:
            continue
        job_type, a, e = choice
        params = prm.code_params(job_type, a, e)
        e_seg = params["e_seg"]
        shift = int(rng.integers(0, 8))
        base = int(rng.integers(0x100, 0x10000)) * 16

        # second segment starts E_r bytes into the buffer
        address = base + e_seg if params["segmented"] and rng.random() < 0.5 else base
        if rng.random() < 0.5:
            memory = rng.integers(-128, 128, e_seg)
        else:
            memory = rng.integers(-40, 41, e_seg) << int(rng.integers(0, 3))
            memory = np.clip(memory, -128, 127)

        y = ratematch.recover(memory, params["n_log2"], params["rm_mode"], params["uplink"], shift)
        core = core_of(int(rng.integers(0, 2)))
        half = int(rng.integers(0, 2))
        lines = ["case {}".format(count),
                 "req {} {} {} {} {} {} {} {}".format(
                     core, half, format(address, "08x"), e_seg, params["n_log2"], params["rm_mode"],
                     params["uplink"], shift)]
        first = address & ~15
        last = (address + e_seg + 15) & ~15
        image = rng.integers(0, 256, last - first)
        image[address - first:address - first + e_seg] = memory & 0xFF
        for beat in range(first, last, 16):
            word = 0
            for byte in range(16):
                word |= int(image[beat - first + byte]) << (8 * byte)
            lines.append("mem {} {}".format(format(beat, "08x"), hex_width(word, 128)))
        for group in range(len(y) // 8):
            lines.append("expect {} {}".format(group, hex_width(pack_group(y[8 * group:8 * group + 8]), 48)))
        lines.append("end")
        handle.write("\n".join(lines) + "\n")
        count += 1
    return count


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------

GENERATORS = {"core": generate_core, "construct": generate_construct, "recovery": generate_recovery}


def int_list(text):
    return tuple(int(item) for item in text.split(",") if item)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m gwmodel.cases")
    parser.add_argument("kind", choices=sorted(GENERATORS))
    parser.add_argument("--build", choices=sorted(BUILDS), default="handset")
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--shortcuts", choices=SHORTCUT_MODES, default="all")
    parser.add_argument("--n-log2", type=int_list, default=None)
    parser.add_argument("--list-sizes", type=int_list, default=None)
    parser.add_argument("--first-lists", type=int_list, default=None)
    parser.add_argument("--sequence", type=sequence_list, default=None,
                        help="core jobs in this order, as 8,2:noise,8/1:late (L, L/L_1, kind)")
    parser.add_argument("--repeat", type=int, default=1, help="times the sequence is drawn")
    parser.add_argument("--min-cycles", type=int, default=0,
                        help="shortest decode of a sequence job, so that the next job's tables are written in time")
    parser.add_argument("--known", choices=KNOWN_MODES + (KNOWN_SOME,), default="none",
                        help="known payload bits of core and construction cases")
    parser.add_argument("--known-wrong", type=float, default=0.0,
                        help="chance that a known value differs from the sent payload bit")
    parser.add_argument("--a-range", type=int_list, default=None,
                        help="smallest and largest payload size A of core jobs, as 12,19")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args(argv)

    allowed = BUILDS[opts.build]["n_log2"]
    opts.n_log2 = tuple(n for n in (opts.n_log2 or allowed) if n in allowed)
    if not opts.n_log2:
        parser.error("no mother code size of the build selected")
    list_max = BUILDS[opts.build]["list_max"]
    opts.list_sizes = opts.list_sizes or BUILDS[opts.build]["list_sizes"]
    if any(not 1 <= size <= list_max for size in opts.list_sizes):
        parser.error("list sizes are 1 to {} in this build".format(list_max))
    if opts.first_lists and any(not 1 <= size < prm.LIST_FIELD for size in opts.first_lists):
        parser.error("first list sizes are 1 to {}".format(prm.LIST_FIELD - 1))
    if opts.sequence:
        if opts.kind != "core":
            parser.error("a sequence is for core cases only")
        if any(not 1 <= size <= list_max or not 0 <= first < size for size, first, _ in opts.sequence):
            parser.error("sequence list sizes are 1 to {} with a first list size below L".format(list_max))
        opts.count = len(opts.sequence) * opts.repeat

    if opts.kind == "construct" and opts.known not in ("none", "random", "all"):
        parser.error("construction cases take --known none, random or all")
    opts.known_rng = np.random.default_rng((opts.seed, KNOWN_STREAM))

    folder = pathlib.Path(opts.out)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "{}.txt".format(opts.kind)
    rng = np.random.default_rng(opts.seed)
    with open(path, "w") as handle:
        written = GENERATORS[opts.kind](opts, rng, handle)
    print("{}: {} cases".format(path, written))
    if written < opts.count:
        print("only {} of {} cases could be drawn for n_log2 {}".format(written, opts.count, opts.n_log2))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
