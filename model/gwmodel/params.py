# ============================================================================
# params.py : code parameters and descriptor field checks
# ============================================================================

from . import tables

# ----------------------------------------------------------------------------
# Enumerations as gw_pkg
# ----------------------------------------------------------------------------

DEC_DCI  = 0
DEC_PBCH = 1
DEC_UCI  = 2
ENC_DCI  = 4
ENC_PBCH = 5
ENC_UCI  = 6

ST_OK        = 0
ST_CRC_FAIL  = 1
ST_INVALID   = 2
ST_DEADLINE  = 3

RM_REPEAT  = 0
RM_PUNCT   = 1
RM_SHORTEN = 2

JOB_TYPES   = (DEC_DCI, DEC_PBCH, DEC_UCI, ENC_DCI, ENC_PBCH, ENC_UCI)

# ----------------------------------------------------------------------------
# Builds as the gw_cfg_pkg values
# ----------------------------------------------------------------------------

BUILDS = {
    "handset": {
        "id": 1, "decode": (DEC_DCI, DEC_PBCH), "encode": (ENC_UCI,),
        "n_max_dec": 9, "n_max_enc": 10, "cores": 2, "list_max": 8, "lanes": 64, "fork": 3,
    },
    "smallcell": {
        "id": 2, "decode": (DEC_UCI,), "encode": (ENC_DCI, ENC_PBCH),
        "n_max_dec": 10, "n_max_enc": 9, "cores": 3, "list_max": 8, "lanes": 64, "fork": 3,
    },
    "l16": {
        "id": 4, "decode": (DEC_UCI,), "encode": (ENC_DCI, ENC_PBCH),
        "n_max_dec": 10, "n_max_enc": 9, "cores": 2, "list_max": 16, "lanes": 64, "fork": 4,
    },
    "layout": {
        "id": 3, "decode": (DEC_UCI,), "encode": (ENC_DCI, ENC_PBCH),
        "n_max_dec": 7, "n_max_enc": 7, "cores": 1, "list_max": 2, "lanes": 8, "fork": 3,
    },
}

E_MAX       = 8192
N_MIN_LOG2  = 5
LIST_MAX    = 8
LIST_FIELD  = 16
RNTI_MAX    = 4
KNOWN_W     = 32


def is_uplink(job_type):
    return job_type in (DEC_UCI, ENC_UCI)


def is_encode(job_type):
    return job_type >= ENC_DCI


def base_type(job_type):
    return job_type & 3


# ----------------------------------------------------------------------------
# Code parameters
# ----------------------------------------------------------------------------

def code_params(job_type, a, e):
    uplink    = is_uplink(job_type)
    segmented = uplink and (a >= 1013 or (a >= 360 and e >= 1088))
    filler    = segmented and (a % 2 == 1)
    a_seg     = (a + 1) // 2 if segmented else a
    e_seg     = e // 2 if segmented else e

    if not uplink:
        crc_type = tables.CRC_24C
    elif a >= 20:
        crc_type = tables.CRC_11
    else:
        crc_type = tables.CRC_6
    k = a_seg + tables.crc_length(crc_type)

    n_pc, n_pc_wm = 0, 0
    if uplink and 12 <= a <= 19:
        n_pc    = 3
        n_pc_wm = 1 if e_seg - k + 3 > 192 else 0

    # mother code length, TS 38.212 5.3.1
    e_log2 = (e_seg - 1).bit_length()
    if 8 * e_seg <= 9 * 2 ** (e_log2 - 1) and 16 * k < 9 * e_seg:
        n1 = e_log2 - 1
    else:
        n1 = e_log2
    n2     = (8 * k - 1).bit_length()
    n_max  = 10 if uplink else 9
    n_log2 = max(min(n1, n2, n_max), N_MIN_LOG2)

    n_size = 1 << n_log2
    if e_seg >= n_size:
        rm_mode = RM_REPEAT
    elif 16 * k <= 7 * e_seg:
        rm_mode = RM_PUNCT
    else:
        rm_mode = RM_SHORTEN

    return {
        "valid":     1,
        "uplink":    int(uplink),
        "segmented": int(segmented),
        "filler":    int(filler),
        "a_seg":     a_seg,
        "e_seg":     e_seg,
        "k":         k,
        "n_log2":    n_log2,
        "rm_mode":   rm_mode,
        "crc_type":  crc_type,
        "n_pc":      n_pc,
        "n_pc_wm":   n_pc_wm,
    }


# ----------------------------------------------------------------------------
# List field of a descriptor and of BUILD
# ----------------------------------------------------------------------------

def list_field(list_size):
    """4-bit field value of a list size, 16 written as 0."""
    return list_size % LIST_FIELD


def list_size_of(field, list_max=LIST_MAX):
    """List size of a field value, 0 when the field is INVALID in this build.

    The value 16 is accepted as the size it stands for, so callers may pass
    either the field or the list size.
    """
    if field == LIST_FIELD:
        field = 0
    if not 0 <= field < LIST_FIELD:
        return 0
    if field == 0:
        return LIST_FIELD if list_max >= LIST_FIELD else 0
    return field


# ----------------------------------------------------------------------------
# Attempts of an adaptive job as gw_pkg
# ----------------------------------------------------------------------------

COST_TURNAROUND = 4


def next_list(size, list_size):
    return min(2 * size, list_size)


def attempt_lists(first_list, list_size):
    """List sizes of the attempts in order, (L,) for a fixed-list job."""
    if first_list == 0:
        return (list_size,)
    if not 1 <= first_list < list_size:
        raise ValueError("first list size {} not below L = {}".format(first_list, list_size))
    sizes = [first_list]
    while sizes[-1] < list_size:
        sizes.append(next_list(sizes[-1], list_size))
    return tuple(sizes)


def attempt_count(first_list, list_size):
    return len(attempt_lists(first_list, list_size))


def attempt_cycles(cycles, count):
    """Worst-case decode time D_w of a job of count attempts of D cycles."""
    return count * cycles + COST_TURNAROUND * (count - 1)


def finish_offset(cycles, attempt):
    """Cycles from start to the end of attempt k (1-based), F_k - S."""
    return attempt * cycles + COST_TURNAROUND * (attempt - 1)


# ----------------------------------------------------------------------------
# Descriptor field checks, False gives INVALID
# ----------------------------------------------------------------------------

def first_list_ok(first_list, list_size, list_max=LIST_MAX):
    """First list size field of a decode job, 0 or below L."""
    if first_list == 0:
        return True
    return 1 <= first_list < list_size_of(list_size, list_max)


def fields_ok(job_type, a, e, list_size=1, rnti_count=1, build=None,
              in_addr=0, result_addr=0, out_addr=0, first_list=0, known_mask=0):
    if job_type not in JOB_TYPES:
        return False
    if build is not None:
        carried = BUILDS[build]["encode" if is_encode(job_type) else "decode"]
        if job_type not in carried:
            return False

    kind = base_type(job_type)
    if kind == DEC_DCI and not 12 <= a <= 140:
        return False
    if kind == DEC_PBCH and (a != 32 or e != 864):
        return False
    if kind == DEC_UCI and not 12 <= a <= 1706:
        return False
    if not 1 <= e <= E_MAX:
        return False

    params = code_params(job_type, a, e)
    if params["e_seg"] < params["k"] + params["n_pc"]:
        return False
    if params["k"] > 1 << params["n_log2"]:
        return False
    if build is not None:
        n_max = BUILDS[build]["n_max_enc" if is_encode(job_type) else "n_max_dec"]
        if params["n_log2"] > n_max:
            return False
    if in_addr % 16 or result_addr % 16:
        return False
    if is_encode(job_type) and out_addr % 16:
        return False

    if not is_encode(job_type):
        list_max = LIST_MAX if build is None else BUILDS[build]["list_max"]
        if not 1 <= list_size_of(list_size, list_max) <= list_max:
            return False
        if not first_list_ok(first_list, list_size, list_max):
            return False
        if job_type == DEC_DCI and not 1 <= rnti_count <= RNTI_MAX:
            return False
        if not 0 <= known_mask < 1 << KNOWN_W or known_mask >> a:
            return False
    return True


# ----------------------------------------------------------------------------
# Known bits of one segment by CRC input index, as gw_pkg::known_of_segment
# ----------------------------------------------------------------------------

def known_of_segment(params, known_mask, known_value, seg2=False, job_type=None):
    """33-bit (mask, value) of a segment from descriptor words 10 and 11."""
    if not 0 <= known_mask < 1 << KNOWN_W or not 0 <= known_value < 1 << KNOWN_W:
        raise ValueError("known bits are descriptor words of {} bits".format(KNOWN_W))
    if seg2 or (job_type is not None and is_encode(job_type)):
        return 0, 0
    value = known_value & known_mask
    if params["filler"]:
        return known_mask << 1, value << 1
    return known_mask, value


# ----------------------------------------------------------------------------
# Packing of gw_pkg::code_params_t, most significant field first
# ----------------------------------------------------------------------------

CODE_PARAMS_FIELDS = (
    ("valid", 1), ("uplink", 1), ("segmented", 1), ("filler", 1),
    ("a_seg", 11), ("e_seg", 14), ("k", 11), ("n_log2", 4),
    ("rm_mode", 2), ("crc_type", 2), ("n_pc", 2), ("n_pc_wm", 1),
)


def pack_fields(values, fields):
    word = 0
    for name, width in fields:
        value = values[name]
        assert 0 <= value < 1 << width, (name, value)
        word = (word << width) | value
    return word


def pack_code_params(params):
    return pack_fields(params, CODE_PARAMS_FIELDS)


CODE_PARAMS_BITS = sum(width for _, width in CODE_PARAMS_FIELDS)
