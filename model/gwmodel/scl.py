# ============================================================================
# scl.py : list decoder, fixed point and floating point
# ============================================================================

import numpy as np

from . import construct as con
from . import encoder
from . import params as prm

# ----------------------------------------------------------------------------
# Number formats
# ----------------------------------------------------------------------------

class Widths:
    """Saturation limits of one number format, None for floating point."""

    def __init__(self, channel, internal, metric, absolute=20, f_rule="minsum", metric_rule="hardware"):
        self.channel = channel
        self.internal = internal
        self.metric = metric
        self.floating = channel is None
        self.f_rule = f_rule
        self.metric_rule = metric_rule
        if self.floating:
            self.llr_max = None
            self.pm_max = None
            self.abs_max = None
        else:
            self.channel_max = (1 << (channel - 1)) - 1
            self.llr_max = (1 << (internal - 1)) - 1
            self.pm_max = (1 << metric) - 1
            self.abs_max = (1 << absolute) - 1


FIXED = Widths(6, 8, 12)
WIDE = Widths(24, 40, 56, absolute=62)
FLOAT = Widths(None, None, None)
FLOAT_EXACT = Widths(None, None, None, f_rule="exact")
FLOAT_LLR = Widths(None, None, None, f_rule="exact", metric_rule="exact")


# ----------------------------------------------------------------------------
# List decoder of one segment
# ----------------------------------------------------------------------------

class ListDecoder:

    def __init__(self, code, list_size, widths=FIXED):
        if not 1 <= list_size <= prm.LIST_FIELD:
            raise ValueError("list size {} outside 1 to {}".format(list_size, prm.LIST_FIELD))
        self.code = code
        self.size = list_size
        self.widths = widths
        self.dtype = np.float64 if widths.floating else np.int64

        self.pm = np.zeros(list_size, dtype=self.dtype)
        self.inf = np.ones(list_size, dtype=bool)
        self.inf[0] = False
        self.offset = self.dtype(0)
        self.pc = np.zeros(list_size, dtype=np.int64)
        self.syndrome = np.zeros(list_size, dtype=np.int64)
        self.u = np.zeros((list_size, code.n_size), dtype=np.int8)
        self.mismatches = np.zeros(list_size, dtype=np.int64)
        self.entry = 0
        self.forks = 0
        self.ties = 0
        self.min_ties = 0
        self.saturations = 0
        self.peak = 0

    # ------------------------------------------------------------------------
    # Arithmetic
    # ------------------------------------------------------------------------

    def f_op(self, a, b):
        if self.widths.f_rule == "exact":
            total = a + b
            diff = a - b
            magnitude = np.minimum(np.abs(a), np.abs(b))
            value = np.where((a < 0) ^ (b < 0), -magnitude, magnitude)
            return value + np.log1p(np.exp(-np.abs(total))) - np.log1p(np.exp(-np.abs(diff)))
        magnitude = np.minimum(np.abs(a), np.abs(b))
        return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)

    def penalties(self, alpha):
        """Penalty of deciding 0 and of deciding 1 at every position."""
        if self.widths.metric_rule == "exact":
            soft = np.log1p(np.exp(-np.abs(alpha)))
            return np.maximum(-alpha, 0) + soft, np.maximum(alpha, 0) + soft
        magnitude = np.abs(alpha)
        hard = alpha < 0
        return np.where(hard, magnitude, 0), np.where(hard, 0, magnitude)

    def g_op(self, a, b, beta):
        value = np.where(beta.astype(bool), b - a, b + a)
        if self.widths.llr_max is not None:
            value = np.clip(value, -self.widths.llr_max, self.widths.llr_max)
        return value

    def sat_penalty(self, penalty):
        if self.widths.pm_max is not None:
            return np.minimum(penalty, self.widths.pm_max)
        return penalty

    def sat_metric(self, metric):
        if self.widths.pm_max is not None:
            return np.minimum(metric, self.widths.pm_max)
        return metric

    # ------------------------------------------------------------------------
    # Path bookkeeping
    # ------------------------------------------------------------------------

    def clipped(self, raw, live):
        """Live path metrics that saturate, per frame in a batch, and the largest one."""
        if self.widths.pm_max is None:
            return 0
        self.peak = np.maximum(self.peak, np.where(live, raw, 0).max(axis=-1))
        return ((raw > self.widths.pm_max) & live).sum(axis=-1)

    def charge(self, penalty):
        self.saturations = self.saturations + self.clipped(self.pm + penalty, ~self.inf)
        penalty = self.sat_penalty(penalty)
        self.pm = np.where(self.inf, self.pm, self.sat_metric(self.pm + penalty))

    def fork(self, pen0, pen1):
        """Returns parent slot and decided bit of every slot."""
        size = self.size
        candidates = np.empty(2 * size, dtype=self.dtype)
        candidates[0::2] = self.sat_metric(self.pm + self.sat_penalty(pen0))
        candidates[1::2] = self.sat_metric(self.pm + self.sat_penalty(pen1))
        infinite = np.repeat(self.inf, 2)

        # (infinite flag, metric, candidate index), lexsort is stable
        ranked = np.lexsort((candidates, infinite))
        order = ranked[:size]
        finite = 2 * (size - int(self.inf.sum()))
        ordered = candidates[ranked[:finite]]
        if (ordered[1:] == ordered[:-1]).any():
            self.ties += 1
        self.forks += 1
        parent = order >> 1
        bit = order & 1

        raw = np.where(bit.astype(bool), pen1[parent], pen0[parent]) + self.pm[parent]
        self.saturations += int(self.clipped(raw, ~infinite[order]))
        self.pm = candidates[order]
        self.inf = infinite[order]
        self.pc = self.pc[parent]
        self.syndrome = self.syndrome[parent]
        self.u = self.u[parent]
        self.mismatches = self.mismatches[parent]

        # normalization to slot 0
        best = self.pm[0]
        self.pm = np.where(self.inf, self.pm, self.pm - best)
        self.offset = self.offset + best
        if self.widths.abs_max is not None:
            self.offset = min(self.offset, self.widths.abs_max)
        return parent, bit

    def decided(self, bit):
        column = self.code.entry_column[self.entry]
        self.syndrome = self.syndrome ^ np.where(bit.astype(bool), column, 0)
        self.entry += 1

    def known(self, index, alpha, pen0, pen1):
        """Known leaf, every path takes the value and counts a differing hard decision."""
        value = int(self.code.leaf_value[index])
        bit = np.full(self.pm.shape, value, dtype=np.int64)
        self.charge(pen1 if value else pen0)
        self.mismatches = self.mismatches + ((alpha < 0) != bool(value))
        self.pc ^= bit
        self.decided(bit)
        self.u[..., index] = value
        return bit

    def rotate(self, count=1):
        for _ in range(count % 5):
            self.pc = (self.pc >> 1) | ((self.pc & 1) << 4)

    # ------------------------------------------------------------------------
    # Tree walk
    # ------------------------------------------------------------------------

    def walk(self, v, stage, alpha):
        """Returns beta of every slot and the slot each came from at entry."""
        code = self.code
        size = 1 << stage
        first_leaf = v * size - code.n_size
        identity = np.arange(self.size)

        if v >= code.n_size:
            return self.leaf(first_leaf, alpha[:, 0])

        kind = code.node[v]
        if kind == con.NODE_RATE0:
            self.rotate(size)
            self.charge(self.penalties(alpha)[0].sum(axis=1))
            return np.zeros((self.size, size), dtype=np.int8), identity

        if kind == con.NODE_REP:
            pen0, pen1 = self.penalties(alpha)
            parent, bit = self.fork(pen0.sum(axis=1), pen1.sum(axis=1))
            self.rotate(size)
            self.pc ^= bit
            self.decided(bit)
            self.u[:, first_leaf + size - 1] = bit
            return np.repeat(bit[:, None], size, axis=1).astype(np.int8), parent

        if kind == con.NODE_RATE1:
            return self.rate1(first_leaf, size, alpha)

        if kind == con.NODE_SPC:
            return self.spc(first_leaf, size, alpha)

        half = size // 2
        left_in = alpha[:, :half]
        right_in = alpha[:, half:]
        beta_left, ancestor_left = self.walk(2 * v, stage - 1, self.f_op(left_in, right_in))
        left_in = left_in[ancestor_left]
        right_in = right_in[ancestor_left]
        beta_right, ancestor_right = self.walk(2 * v + 1, stage - 1, self.g_op(left_in, right_in, beta_left))
        beta_left = beta_left[ancestor_right]
        beta = np.concatenate([beta_left ^ beta_right, beta_right], axis=1)
        return beta, ancestor_left[ancestor_right]

    def leaf(self, index, alpha):
        code = self.code
        identity = np.arange(self.size)
        self.rotate()
        kind = code.leaf[index]
        pen0, pen1 = self.penalties(alpha)

        if kind == con.LEAF_FROZEN:
            self.charge(pen0)
            return np.zeros((self.size, 1), dtype=np.int8), identity

        if kind == con.LEAF_PC:
            bit = self.pc & 1
            self.charge(np.where(bit.astype(bool), pen1, pen0))
            self.u[:, index] = bit
            return bit[:, None].astype(np.int8), identity

        if kind == con.LEAF_KNOWN:
            bit = self.known(index, alpha, pen0, pen1)
            return bit[:, None].astype(np.int8), identity

        parent, bit = self.fork(pen0, pen1)
        self.pc ^= bit
        self.decided(bit)
        self.u[:, index] = bit
        return bit[:, None].astype(np.int8), parent

    def rate1(self, first_leaf, size, alpha):
        ancestor = np.arange(self.size)
        x = np.zeros((self.size, size), dtype=np.int8)
        for j in range(size):
            parent, bit = self.fork(*self.penalties(alpha[:, j]))
            alpha = alpha[parent]
            x = x[parent]
            x[:, j] = bit
            ancestor = ancestor[parent]
            self.decided(bit)

        # the PC register is dead after the last PC position
        self.u[:, first_leaf:first_leaf + size] = polar_rows(x)
        self.rotate(size)
        return x, ancestor

    def spc(self, first_leaf, size, alpha):
        """Even-weight words: parity flip at entry, then m - 1 forks that skip p."""
        if self.widths.metric_rule != "hardware":
            raise ValueError("the SPC shortcut is defined for the hardware-friendly metric only")
        rows = np.arange(self.size)
        ancestor = rows
        magnitude = np.abs(alpha)
        hard = (alpha < 0).astype(np.int8)

        # least reliable position, ties to the lower one
        p = np.argmin(magnitude, axis=1)
        smallest = magnitude[rows, p]
        if ((magnitude == smallest[:, None]).sum(axis=1) > 1)[~self.inf].any():
            self.min_ties += 1

        # entry flip on odd parity
        x = hard.copy()
        odd = hard.sum(axis=1) & 1
        x[rows, p] ^= odd.astype(np.int8)
        self.charge(np.where(odd.astype(bool), smallest, 0))

        for k in range(size - 1):
            j = np.where(k < p, k, k + 1)
            settled = x[rows, p] == hard[rows, p]
            flip = np.where(settled, magnitude[rows, j] + smallest, magnitude[rows, j] - smallest)
            parent, bit = self.fork(np.zeros_like(flip), flip)
            magnitude = magnitude[parent]
            hard = hard[parent]
            p = p[parent]
            j = j[parent]
            smallest = smallest[parent]
            x = x[parent]
            ancestor = ancestor[parent]
            x[rows, j] ^= bit.astype(np.int8)
            x[rows, p] ^= bit.astype(np.int8)

        # x_0 carries no entry, x_j takes entry j - 1
        columns = self.code.entry_column[self.entry:self.entry + size - 1]
        for j in range(1, size):
            self.syndrome = self.syndrome ^ np.where(x[:, j].astype(bool), columns[j - 1], 0)
        self.entry += size - 1
        self.u[:, first_leaf:first_leaf + size] = polar_rows(x)
        self.rotate(size)
        return x, ancestor

    # ------------------------------------------------------------------------
    # Decode and selection
    # ------------------------------------------------------------------------

    def run(self, y):
        alpha = np.asarray(y, dtype=self.dtype)[None, :].repeat(self.size, axis=0)
        self.walk(1, self.code.n_log2, alpha)
        return self

    def absolute(self, slot):
        value = self.pm[slot] + self.offset
        if self.widths.abs_max is not None:
            value = min(value, self.widths.abs_max)
        return value

    def select(self, rntis=()):
        code = self.code
        passes = []
        for slot in range(self.size):
            if self.inf[slot]:
                continue
            syndrome = int(self.syndrome[slot])
            if prm.base_type(code.job_type) == prm.DEC_DCI:
                residue = syndrome ^ code.crc_expected
                if residue >> 16 == 0:
                    for index, rnti in enumerate(rntis):
                        if residue & 0xFFFF == rnti:
                            passes.append((slot, index))
                            break
            elif syndrome == 0:
                passes.append((slot, 0))

        # lowest metric wins, ties go to the lower slot
        finite = [slot for slot in range(self.size) if not self.inf[slot]]
        if passes:
            chosen, rnti_idx = min(passes, key=lambda item: (self.pm[item[0]], item[0]))
            status = prm.ST_OK
        else:
            chosen = min(finite, key=lambda slot: (self.pm[slot], slot))
            rnti_idx = 0
            status = prm.ST_CRC_FAIL

        others = [self.pm[slot] for slot in range(self.size) if slot != chosen and not self.inf[slot]]
        if others:
            gap = min(others) - self.pm[chosen]
        else:
            gap = 32767

        return {
            "status":   status,
            "rnti_idx": rnti_idx,
            "slot":     chosen,
            "metric":   self.absolute(chosen),
            "gap":      gap,
            "payload":  self.payload(chosen),
            "cycles":   code.cycles,
            "saturations": int(self.saturations),
            "peak_metric": self.peak,
            "mismatches": int(self.mismatches[chosen]),
        }

    def payload(self, slot):
        code = self.code
        bits = np.zeros(code.a_seg, dtype=np.int64)
        for entry, leaf in zip(code.info_table, code.entry_leaf):
            if entry["payload"]:
                bits[entry["payload_idx"]] = self.u[slot, leaf]
        return bits


def polar_rows(x):
    """u = x G_m per row."""
    return encoder.polar_transform(x).astype(np.int8)


def decode_segment(code, y, list_size, rntis=(), widths=FIXED):
    decoder = ListDecoder(code, list_size, widths).run(y)
    result = decoder.select(rntis)
    result["ties"] = decoder.ties
    result["forks"] = decoder.forks
    return result, decoder


# ----------------------------------------------------------------------------
# Same decoder over a batch of frames, for the error-rate sweep
# ----------------------------------------------------------------------------

class BatchDecoder(ListDecoder):
    """ListDecoder with a leading frame axis on every per-path array.

    Every frame walks the same tree, so one pass of the walk serves the whole
    batch. Selection runs per frame through ListDecoder.select.
    """

    def __init__(self, code, list_size, frames, widths=FIXED):
        super().__init__(code, list_size, widths)
        self.frames = frames
        self.rows = np.arange(frames)[:, None]
        self.identity = np.tile(np.arange(list_size), (frames, 1))
        self.pm = np.tile(self.pm, (frames, 1))
        self.inf = np.tile(self.inf, (frames, 1))
        self.offset = np.zeros(frames, dtype=self.dtype)
        self.pc = np.zeros((frames, list_size), dtype=np.int64)
        self.syndrome = np.zeros((frames, list_size), dtype=np.int64)
        self.u = np.zeros((frames, list_size, code.n_size), dtype=np.int8)
        self.mismatches = np.zeros((frames, list_size), dtype=np.int64)
        self.saturations = np.zeros(frames, dtype=np.int64)
        self.peak = np.zeros(frames, dtype=self.dtype)

    def pick(self, values, slots):
        return values[self.rows, slots]

    def fork(self, pen0, pen1):
        size = self.size
        candidates = np.empty((self.frames, 2 * size), dtype=self.dtype)
        candidates[:, 0::2] = self.sat_metric(self.pm + self.sat_penalty(pen0))
        candidates[:, 1::2] = self.sat_metric(self.pm + self.sat_penalty(pen1))
        infinite = np.repeat(self.inf, 2, axis=1)

        order = np.lexsort((candidates, infinite), axis=-1)[:, :size]
        self.forks += 1
        parent = order >> 1
        bit = order & 1

        pen0 = np.broadcast_to(pen0, candidates[:, 0::2].shape)
        pen1 = np.broadcast_to(pen1, candidates[:, 0::2].shape)
        raw = np.where(bit.astype(bool), self.pick(pen1, parent), self.pick(pen0, parent)) + self.pick(self.pm, parent)
        self.saturations += self.clipped(raw, ~self.pick(infinite, order))

        self.pm = self.pick(candidates, order)
        self.inf = self.pick(infinite, order)
        self.pc = self.pick(self.pc, parent)
        self.syndrome = self.pick(self.syndrome, parent)
        self.u = self.pick(self.u, parent)
        self.mismatches = self.pick(self.mismatches, parent)

        best = self.pm[:, :1]
        self.pm = np.where(self.inf, self.pm, self.pm - best)
        self.offset = self.offset + best[:, 0]
        if self.widths.abs_max is not None:
            self.offset = np.minimum(self.offset, self.widths.abs_max)
        return parent, bit

    def walk(self, v, stage, alpha):
        code = self.code
        size = 1 << stage
        first_leaf = v * size - code.n_size

        if v >= code.n_size:
            return self.leaf(first_leaf, alpha[:, :, 0])

        kind = code.node[v]
        if kind == con.NODE_RATE0:
            self.rotate(size)
            self.charge(self.penalties(alpha)[0].sum(axis=2))
            return np.zeros((self.frames, self.size, size), dtype=np.int8), self.identity

        if kind == con.NODE_REP:
            pen0, pen1 = self.penalties(alpha)
            parent, bit = self.fork(pen0.sum(axis=2), pen1.sum(axis=2))
            self.rotate(size)
            self.pc ^= bit
            self.decided(bit)
            self.u[:, :, first_leaf + size - 1] = bit
            return np.repeat(bit[:, :, None], size, axis=2).astype(np.int8), parent

        if kind == con.NODE_RATE1:
            return self.rate1(first_leaf, size, alpha)

        if kind == con.NODE_SPC:
            return self.spc(first_leaf, size, alpha)

        half = size // 2
        left_in = alpha[:, :, :half]
        right_in = alpha[:, :, half:]
        beta_left, ancestor_left = self.walk(2 * v, stage - 1, self.f_op(left_in, right_in))
        left_in = self.pick(left_in, ancestor_left)
        right_in = self.pick(right_in, ancestor_left)
        beta_right, ancestor_right = self.walk(2 * v + 1, stage - 1, self.g_op(left_in, right_in, beta_left))
        beta_left = self.pick(beta_left, ancestor_right)
        beta = np.concatenate([beta_left ^ beta_right, beta_right], axis=2)
        return beta, self.pick(ancestor_left, ancestor_right)

    def leaf(self, index, alpha):
        self.rotate()
        kind = self.code.leaf[index]
        pen0, pen1 = self.penalties(alpha)

        if kind == con.LEAF_FROZEN:
            self.charge(pen0)
            return np.zeros((self.frames, self.size, 1), dtype=np.int8), self.identity

        if kind == con.LEAF_PC:
            bit = self.pc & 1
            self.charge(np.where(bit.astype(bool), pen1, pen0))
            self.u[:, :, index] = bit
            return bit[:, :, None].astype(np.int8), self.identity

        if kind == con.LEAF_KNOWN:
            bit = self.known(index, alpha, pen0, pen1)
            return bit[:, :, None].astype(np.int8), self.identity

        parent, bit = self.fork(pen0, pen1)
        self.pc ^= bit
        self.decided(bit)
        self.u[:, :, index] = bit
        return bit[:, :, None].astype(np.int8), parent

    def rate1(self, first_leaf, size, alpha):
        ancestor = self.identity
        x = np.zeros((self.frames, self.size, size), dtype=np.int8)
        for j in range(size):
            parent, bit = self.fork(*self.penalties(alpha[:, :, j]))
            alpha = self.pick(alpha, parent)
            x = self.pick(x, parent)
            x[:, :, j] = bit
            ancestor = self.pick(ancestor, parent)
            self.decided(bit)

        self.u[:, :, first_leaf:first_leaf + size] = polar_rows(x)
        self.rotate(size)
        return x, ancestor

    def spc(self, first_leaf, size, alpha):
        if self.widths.metric_rule != "hardware":
            raise ValueError("the SPC shortcut is defined for the hardware-friendly metric only")
        magnitude = np.abs(alpha)
        hard = (alpha < 0).astype(np.int8)
        ancestor = self.identity
        p = np.argmin(magnitude, axis=2)
        smallest = np.take_along_axis(magnitude, p[:, :, None], axis=2)[:, :, 0]

        x = hard.copy()
        odd = (hard.sum(axis=2) & 1).astype(np.int8)
        np.put_along_axis(x, p[:, :, None], (np.take_along_axis(x, p[:, :, None], axis=2)[:, :, 0] ^ odd)[:, :, None],
                          axis=2)
        self.charge(np.where(odd.astype(bool), smallest, 0))

        for k in range(size - 1):
            j = np.where(k < p, k, k + 1)
            at_p = np.take_along_axis(x, p[:, :, None], axis=2)[:, :, 0]
            settled = at_p == np.take_along_axis(hard, p[:, :, None], axis=2)[:, :, 0]
            at_j = np.take_along_axis(magnitude, j[:, :, None], axis=2)[:, :, 0]
            flip = np.where(settled, at_j + smallest, at_j - smallest)
            parent, bit = self.fork(np.zeros_like(flip), flip)
            magnitude = self.pick(magnitude, parent)
            hard = self.pick(hard, parent)
            p = self.pick(p, parent)
            j = self.pick(j, parent)
            smallest = self.pick(smallest, parent)
            x = self.pick(x, parent)
            ancestor = self.pick(ancestor, parent)
            bit = bit.astype(np.int8)
            for position in (j, p):
                here = np.take_along_axis(x, position[:, :, None], axis=2)[:, :, 0] ^ bit
                np.put_along_axis(x, position[:, :, None], here[:, :, None], axis=2)

        columns = self.code.entry_column[self.entry:self.entry + size - 1]
        for j in range(1, size):
            self.syndrome = self.syndrome ^ np.where(x[:, :, j].astype(bool), columns[j - 1], 0)
        self.entry += size - 1
        self.u[:, :, first_leaf:first_leaf + size] = polar_rows(x)
        self.rotate(size)
        return x, ancestor

    def run(self, y):
        alpha = np.asarray(y, dtype=self.dtype)[:, None, :].repeat(self.size, axis=1)
        self.walk(1, self.code.n_log2, alpha)
        return self

    def frame(self, index):
        """Plain ListDecoder holding the final state of one frame."""
        single = ListDecoder.__new__(ListDecoder)
        single.code = self.code
        single.size = self.size
        single.widths = self.widths
        single.dtype = self.dtype
        single.pm = self.pm[index]
        single.inf = self.inf[index]
        single.offset = self.offset[index]
        single.pc = self.pc[index]
        single.syndrome = self.syndrome[index]
        single.u = self.u[index]
        single.mismatches = self.mismatches[index]
        single.forks = self.forks
        single.ties = 0
        single.min_ties = 0
        single.saturations = self.saturations[index]
        single.peak = self.peak[index]
        return single


def decode_batch(code, ys, list_size, rntis=(), widths=FIXED):
    """Results of decode_segment for every row of ys, without the tie count."""
    ys = np.asarray(ys)
    batch = BatchDecoder(code, list_size, len(ys), widths).run(ys)
    return [batch.frame(index).select(rntis) for index in range(len(ys))]
