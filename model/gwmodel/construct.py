# ============================================================================
# construct.py : frozen set, node map, info table and cost
# ============================================================================

import functools

import numpy as np

from . import params as prm
from . import tables

# ----------------------------------------------------------------------------
# Node and leaf codes as gw_pkg::node_e and gw_pkg::leaf_e
# ----------------------------------------------------------------------------

NODE_ORD   = 0
NODE_RATE0 = 1
NODE_RATE1 = 2
NODE_REP   = 3
NODE_SPC   = 4

LEAF_FROZEN = 0
LEAF_INFO   = 1
LEAF_PC     = 2
LEAF_KNOWN  = 3

LEAF_VALUE_BIT = 2

LANES        = 64
SHORTCUT_MAX = 6

COST_READ_LAT   = 2
COST_LEAF       = 1
COST_RATE0      = 2
COST_REP_SUM    = 2
COST_FORK       = 3
COST_RATE1_TAIL = 1
COST_SPC_ENTRY  = 4
COST_SELECT     = 6

SLOT_WR_BITS = 192
NODE_W       = 3
NODES_PER_WR = 64
INFO_PER_WR  = 4
INFO_ENTRY_W = 40
A_W          = 11
K_W          = 11

SPC_MIN = 4

# enables in the order of CTRL bits 1 to 4, ALL keeps SPC off
SHORTCUTS_ALL  = (True, True, True, False)
SHORTCUTS_SPC  = (True, True, True, True)
SHORTCUTS_NONE = (False, False, False, False)


def shortcut_enables(flags):
    """Rate-0, Rate-1, repetition and SPC enables, SPC off when only three are given."""
    flags = tuple(bool(flag) for flag in flags)
    if len(flags) == 3:
        flags += (False,)
    if len(flags) != 4:
        raise ValueError("four shortcut enables expected, got {}".format(len(flags)))
    return flags


# ----------------------------------------------------------------------------
# Frozen, information and PC positions
# ----------------------------------------------------------------------------

def leaf_types(params):
    """Leaf type per bit index u_0 .. u_(N-1) and the ordered info positions."""
    n_size = 1 << params["n_log2"]
    e_seg = params["e_seg"]
    k = params["k"]
    n_pc = params["n_pc"]
    n_pc_wm = params["n_pc_wm"]
    order = tables.reliability(n_size)
    pattern = tables.subblock_pattern(n_size)

    # pre-frozen positions, TS 38.212 5.4.1.1
    prefrozen = np.zeros(n_size, dtype=bool)
    if e_seg < n_size:
        if params["rm_mode"] == prm.RM_PUNCT:
            prefrozen[pattern[:n_size - e_seg]] = True
            if 4 * e_seg >= 3 * n_size:
                limit = -(-(3 * n_size - 2 * e_seg) // 4)
            else:
                limit = -(-(9 * n_size - 4 * e_seg) // 16)
            prefrozen[:limit] = True
        else:
            prefrozen[pattern[e_seg:]] = True

    # most reliable K + n_PC of the rest
    usable = order[~prefrozen[order]]
    if len(usable) < k + n_pc:
        raise ValueError("{} positions left for K + n_PC = {}".format(len(usable), k + n_pc))
    info_set = usable[len(usable) - (k + n_pc):]

    types = np.full(n_size, LEAF_FROZEN, dtype=np.int64)
    types[info_set] = LEAF_INFO

    # PC positions, TS 38.212 5.3.1.2
    if n_pc:
        plain = n_pc - n_pc_wm
        pc_positions = list(info_set[:plain])
        if n_pc_wm:
            candidates = info_set[n_pc:]
            weights = np.array([bin(int(index)).count("1") for index in candidates])
            lightest = candidates[weights == weights.min()]
            pc_positions += list(lightest[len(lightest) - n_pc_wm:])
        types[pc_positions] = LEAF_PC
    return types


# ----------------------------------------------------------------------------
# Code of one segment
# ----------------------------------------------------------------------------

class Code:
    """Everything construction writes for one job slot."""

    def __init__(self, job_type, a, e, shortcuts=SHORTCUTS_ALL, leaf=None, lanes=LANES, fork=COST_FORK,
                 known_mask=0, known_value=0):
        self.lanes = lanes
        self.fork = fork
        self.job_type = job_type
        self.a = a
        self.e = e
        self.params = prm.code_params(job_type, a, e)
        p = self.params
        self.n_log2 = p["n_log2"]
        self.k = p["k"]
        self.a_seg = p["a_seg"]
        self.crc_type = p["crc_type"]
        self.downlink = not p["uplink"]
        self.filler = p["filler"]
        leaf = leaf_types(p) if leaf is None else np.asarray(leaf, dtype=np.int64)
        self._finish(leaf, shortcuts, known_mask, known_value)

    @classmethod
    def custom(cls, leaf, shortcuts=SHORTCUTS_ALL, lanes=LANES, fork=COST_FORK, known_mask=0, known_value=0):
        """Uplink-style code on a given leaf pattern, for directed decoder cases."""
        code = cls.__new__(cls)
        code.lanes = lanes
        code.fork = fork
        leaf = np.asarray(leaf, dtype=np.int64)
        code.job_type = prm.DEC_UCI
        code.k = int((leaf == LEAF_INFO).sum())
        code.a = code.a_seg = code.k
        code.e = len(leaf)
        code.n_log2 = len(leaf).bit_length() - 1
        code.crc_type = tables.CRC_6
        code.downlink = False
        code.filler = 0
        code.params = None
        code._finish(leaf, shortcuts, known_mask, known_value)
        return code

    def _finish(self, leaf, shortcuts, known_mask=0, known_value=0):
        self.shortcuts = shortcut_enables(shortcuts)
        self.n_size = 1 << self.n_log2
        self.leaf = leaf.copy()
        self.leaf_value = np.zeros(self.n_size, dtype=np.int64)
        self.known_mask = known_mask
        self.known_value = known_value & known_mask
        self.info_positions = np.flatnonzero(self.leaf == LEAF_INFO)
        self.pc_positions = np.flatnonzero(self.leaf == LEAF_PC)
        self.has_pc = len(self.pc_positions) > 0
        self.last_pc = int(self.pc_positions[-1]) if self.has_pc else 0

        # CRC input bit carried by each information leaf
        if self.downlink:
            self.crc_index = np.array(tables.input_interleaver(self.k))
        else:
            self.crc_index = np.arange(self.k)
        self.leaf_crc = np.full(self.n_size, -1, dtype=np.int64)
        self.leaf_crc[self.info_positions] = self.crc_index
        self.columns = tables.crc_columns(self.k, self.crc_type)
        self.crc_expected = tables.dci_expected(self.k) if base_type_dci(self.job_type) else 0

        if self.known_mask:
            self._mark_known()
        self.known_positions = np.flatnonzero(self.leaf == LEAF_KNOWN)
        self._classify()
        self._schedule()

    # ------------------------------------------------------------------------
    # Known leaves
    # ------------------------------------------------------------------------

    def _mark_known(self):
        """Known information leaves by CRC input index, payload bits only.

        The filler bit and the CRC bits are left alone even when the mask
        holds them, because the entry check only admits payload bits.
        """
        for leaf in self.info_positions:
            crc_bit = int(self.leaf_crc[leaf])
            if not self.filler <= crc_bit < self.a_seg:
                continue
            if (self.known_mask >> crc_bit) & 1:
                self.leaf[leaf] = LEAF_KNOWN
                self.leaf_value[leaf] = (self.known_value >> crc_bit) & 1

    # ------------------------------------------------------------------------
    # Node classification
    # ------------------------------------------------------------------------

    def _classify(self):
        n_size = self.n_size
        node = np.zeros(2 * n_size, dtype=np.int64)
        node[n_size:] = self.leaf
        kind = np.zeros(2 * n_size, dtype=np.int64)
        frozen = np.zeros(2 * n_size, dtype=np.int64)
        info = np.zeros(2 * n_size, dtype=np.int64)
        frozen[n_size:] = self.leaf == LEAF_FROZEN
        info[n_size:] = self.leaf == LEAF_INFO
        rate0_on, rate1_on, rep_on, spc_on = self.shortcuts

        # a shortcut node also fits the lanes, its alphas are in registers
        shortcut_max = min(SHORTCUT_MAX, self.lanes.bit_length() - 1)

        for stage in range(1, self.n_log2 + 1):
            size = 1 << stage
            first_node = n_size >> stage
            for v in range(first_node, 2 * first_node):
                frozen[v] = frozen[2 * v] + frozen[2 * v + 1]
                info[v] = info[2 * v] + info[2 * v + 1]
                first_leaf = (v - first_node) * size
                last_leaf = first_leaf + size - 1

                # a known leaf counts as neither frozen nor information, so its nodes stay ORD
                if frozen[v] == size:
                    kind[v] = NODE_RATE0
                elif info[v] == size:
                    kind[v] = NODE_RATE1
                elif frozen[v] == size - 1 and self.leaf[last_leaf] == LEAF_INFO:
                    kind[v] = NODE_REP
                elif info[v] == size - 1 and self.leaf[first_leaf] == LEAF_FROZEN and size >= SPC_MIN:
                    kind[v] = NODE_SPC
                else:
                    kind[v] = NODE_ORD

                # shortcut rules
                after_pc = not self.has_pc or first_leaf > self.last_pc
                allowed = stage <= shortcut_max and v != 1
                if kind[v] == NODE_RATE0 and allowed and rate0_on:
                    node[v] = NODE_RATE0
                elif kind[v] == NODE_RATE1 and allowed and rate1_on and after_pc:
                    node[v] = NODE_RATE1
                elif kind[v] == NODE_REP and allowed and rep_on and after_pc:
                    node[v] = NODE_REP
                elif kind[v] == NODE_SPC and allowed and spc_on and after_pc:
                    node[v] = NODE_SPC
                else:
                    node[v] = NODE_ORD
        self.node = node
        self.node_class = kind

    # ------------------------------------------------------------------------
    # Decode order, info table and cycle count
    # ------------------------------------------------------------------------

    def op_cost(self, stage):
        return op_cost(stage, self.n_log2, self.lanes)

    def _schedule(self):
        entries = []
        self.entry_leaf = []

        def visit(v, stage):
            first_leaf = v * (1 << stage) - self.n_size
            if v >= self.n_size:
                kind = self.leaf[first_leaf]
                if kind in (LEAF_INFO, LEAF_KNOWN):
                    entries.append(self._entry(first_leaf, self.columns[self.leaf_crc[first_leaf]]))
                return self.fork if kind == LEAF_INFO else COST_LEAF
            size = 1 << stage
            kind = self.node[v]
            if kind == NODE_RATE0:
                return COST_RATE0
            if kind == NODE_REP:
                last = first_leaf + size - 1
                entries.append(self._entry(last, self.columns[self.leaf_crc[last]]))
                return COST_REP_SUM + self.fork
            if kind == NODE_RATE1:
                for j in range(size):
                    entries.append(self._entry(first_leaf + j, self._code_bit_column(first_leaf, size, j)))
                return self.fork * size + COST_RATE1_TAIL
            if kind == NODE_SPC:
                # x_0 has a zero column, so code bits 1 to m - 1 only
                for j in range(1, size):
                    entries.append(self._entry(first_leaf + j, self._code_bit_column(first_leaf, size, j)))
                return self.fork * (size - 1) + COST_SPC_ENTRY
            op = self.op_cost(stage)
            return op + visit(2 * v, stage - 1) + op + visit(2 * v + 1, stage - 1)

        self.root_cost = visit(1, self.n_log2)
        self.cycles = self.root_cost + COST_SELECT
        self.info_table = entries
        self.entry_leaf = np.array([entry["leaf"] for entry in entries], dtype=np.int64)
        self.entry_column = np.array([entry["column"] for entry in entries], dtype=np.int64)
        self.entry_known = np.array([entry["known"] for entry in entries], dtype=np.int64)
        self.entry_value = np.array([entry["known_value"] for entry in entries], dtype=np.int64)

    def _code_bit_column(self, first_leaf, size, j):
        """Column of code bit x_j, the XOR over the information leaves of row j of G_m."""
        column = 0
        for i in range(size):
            if i & j == i and self.leaf[first_leaf + i] == LEAF_INFO:
                column ^= int(self.columns[self.leaf_crc[first_leaf + i]])
        return column

    def _entry(self, leaf, column):
        crc_bit = int(self.leaf_crc[leaf])
        payload = crc_bit < self.a_seg
        known = self.leaf[leaf] == LEAF_KNOWN
        return {
            "leaf":        leaf,
            "column":      int(column),
            "payload":     int(payload),
            "payload_idx": crc_bit if payload else 0,
            "known":       int(known),
            "known_value": int(self.leaf_value[leaf]) if known else 0,
        }

    # ------------------------------------------------------------------------
    # Slot memory words
    # ------------------------------------------------------------------------

    def nodemap_words(self):
        entry = self.node.copy()
        entry[self.n_size:] |= self.leaf_value << LEAF_VALUE_BIT
        words = []
        for address in range(2 * self.n_size // NODES_PER_WR):
            word = 0
            for j in range(NODES_PER_WR):
                word |= int(entry[address * NODES_PER_WR + j]) << (NODE_W * j)
            words.append(word)
        return words

    def info_words(self):
        words = []
        for address in range(-(-len(self.info_table) // INFO_PER_WR)):
            word = 0
            for j, entry in enumerate(self.info_table[address * INFO_PER_WR:(address + 1) * INFO_PER_WR]):
                word |= pack_info_entry(entry) << (INFO_ENTRY_W * j)
            words.append(word)
        return words

    def params_word(self):
        word = self.crc_expected
        word = (word << K_W) | len(self.info_table)
        word = (word << K_W) | self.last_pc
        word = (word << 1) | int(self.has_pc)
        word = (word << prm.CODE_PARAMS_BITS) | prm.pack_code_params(self.params)
        word = (word << 4) | self.job_type
        return word

    def slot_writes(self):
        """(mem, addr, data) in the order node map, info table, params."""
        writes = [(0, address, word) for address, word in enumerate(self.nodemap_words())]
        writes += [(1, address, word) for address, word in enumerate(self.info_words())]
        writes.append((2, 0, self.params_word()))
        return writes


def op_cost(stage, n_log2, lanes=LANES):
    """F or G from source stage s, registers hold stages up to log2 P."""
    if stage == n_log2 or (1 << stage) > lanes:
        return max(1, (1 << (stage - 1)) // lanes) + COST_READ_LAT
    return 1


def base_type_dci(job_type):
    return prm.base_type(job_type) == prm.DEC_DCI


def pack_info_entry(entry):
    """gw_pkg::info_entry_t in the low 39 bits of its 40-bit field."""
    word = entry.get("known", 0)
    word = (word << 1) | entry.get("known_value", 0)
    word = (word << 1) | entry["payload"]
    word = (word << (A_W + 1)) | entry["payload_idx"]
    word = (word << 24) | entry["column"]
    return word


@functools.lru_cache(maxsize=256)
def build(job_type, a, e, shortcuts=SHORTCUTS_ALL, lanes=LANES, fork=COST_FORK, known_mask=0, known_value=0):
    """Code of one segment, known_mask and known_value by CRC input index (33 bits)."""
    return Code(job_type, a, e, shortcut_enables(shortcuts), lanes=lanes, fork=fork,
                known_mask=known_mask, known_value=known_value)
