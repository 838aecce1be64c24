# ============================================================================
# job.py : descriptor and record words of a job
# ============================================================================

from . import params as prm

# ----------------------------------------------------------------------------
# Field positions as sw/gw_regs.h, (word, shift, width)
# ----------------------------------------------------------------------------

DESCRIPTOR = {
    "job_type":    (0, 0, 4),
    "list_size":   (0, 4, 4),
    "tag_en":      (0, 8, 1),
    "tag":         (0, 9, 4),
    "tag_gen":     (0, 16, 8),
    "llr_shift":   (0, 24, 3),
    "first_list":  (0, 28, 4),
    "a_len":       (1, 0, 11),
    "e_len":       (1, 16, 14),
    "job_id":      (2, 0, 16),
    "rnti_count":  (2, 16, 3),
    "deadline":    (3, 0, 32),
    "in_addr":     (4, 0, 32),
    "result_addr": (5, 0, 32),
    "out_addr":    (6, 0, 32),
    "rnti0":       (8, 0, 16),
    "rnti1":       (8, 16, 16),
    "rnti2":       (9, 0, 16),
    "rnti3":       (9, 16, 16),
    "known_mask":  (10, 0, 32),
    "known_value": (11, 0, 32),
}

RECORD = {
    "status":           (0, 0, 4),
    "job_type":         (0, 4, 4),
    "core":             (0, 8, 1),
    "rnti_idx":         (0, 9, 2),
    "segmented":        (0, 11, 1),
    "ring":             (0, 12, 2),
    "core_num":         (0, 14, 2),
    "job_id":           (0, 16, 16),
    "predicted_finish": (1, 0, 32),
    "actual_finish":    (2, 0, 32),
    "metric":           (3, 0, 20),
    "list_used":        (3, 20, 5),
    "mismatches":       (3, 25, 6),
    "gap":              (4, 0, 16),
    "a_len":            (5, 0, 11),
    "cycles":           (5, 16, 16),
    "metric2":          (6, 0, 20),
    "list_used2":       (6, 20, 5),
    "mismatches2":      (6, 25, 6),
    "gap2":             (7, 0, 16),
    "cycles2":          (7, 16, 16),
}

DESCRIPTOR_WORDS = 16
RECORD_WORDS     = 8


# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------

def pack(layout, count, values, words=None):
    """Words with the named fields set, over words when given."""
    words = list(words) if words is not None else [0] * count
    for name, value in values.items():
        word, shift, width = layout[name]
        mask = (1 << width) - 1
        if not 0 <= value <= mask:
            raise ValueError("{} = {} does not fit {} bits".format(name, value, width))
        words[word] = (words[word] & ~(mask << shift)) | (value << shift)
    return words


def unpack(layout, words):
    return {name: (words[word] >> shift) & ((1 << width) - 1)
            for name, (word, shift, width) in layout.items()}


def descriptor_words(**values):
    return pack(DESCRIPTOR, DESCRIPTOR_WORDS, values)


def descriptor_fields(words):
    return unpack(DESCRIPTOR, words)


def record_words(**values):
    return pack(RECORD, RECORD_WORDS, values)


def record_fields(words):
    return unpack(RECORD, words)


# ----------------------------------------------------------------------------
# Finish cycles of one segment started at cycle start
# ----------------------------------------------------------------------------

def predicted_finish(start, cycles, first_list, list_size):
    return start + prm.attempt_cycles(cycles, prm.attempt_count(first_list, list_size))


def actual_finish(start, cycles, attempt):
    return start + prm.finish_offset(cycles, attempt)


def admit(start, deadline, cycles, first_list, list_size):
    """Status, first list size run and predicted finish of a job that is not segmented.

    An adaptive job whose D_w misses the deadline while one attempt of D
    cycles meets it runs as a fixed-list job at L.
    """
    finish = predicted_finish(start, cycles, first_list, list_size)
    if finish <= deadline:
        return prm.ST_OK, first_list, finish
    if start + cycles <= deadline:
        return prm.ST_OK, 0, start + cycles
    return prm.ST_DEADLINE, first_list, finish


def admit_segmented(start, deadline, cycles, first_list, list_size, second_start=None):
    """Status, first list size run, starts and predicted finishes of both segments.

    Without second_start, segment 2 runs on the core of segment 1 and
    starts 4 cycles after its predicted finish. Both segments take the
    same decision on the later finish.
    """
    def plan(first):
        finish = predicted_finish(start, cycles, first, list_size)
        second = finish + prm.COST_TURNAROUND if second_start is None else second_start
        return (start, second), (finish, predicted_finish(second, cycles, first, list_size))

    starts, finishes = plan(first_list)
    if max(finishes) <= deadline:
        return prm.ST_OK, first_list, starts, finishes
    fixed_starts, fixed_finishes = plan(0)
    if max(fixed_finishes) <= deadline:
        return prm.ST_OK, 0, fixed_starts, fixed_finishes
    return prm.ST_DEADLINE, first_list, starts, finishes
