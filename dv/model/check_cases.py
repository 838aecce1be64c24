#!/usr/bin/env python3
# ============================================================================
# check_cases.py : reads generated case files back and re-derives them
# ============================================================================

import pathlib
import subprocess
import sys
import tempfile
import types

import numpy as np

from gwmodel import construct as con
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import scl

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def blocks(path, first):
    block = []
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if words[0] == first:
            block = [words]
        elif words[0] == "end":
            yield block
        else:
            block.append(words)


# ----------------------------------------------------------------------------
# Slot words back to a code
# ----------------------------------------------------------------------------

def unpack_params(word):
    names = [name for name, _ in prm.CODE_PARAMS_FIELDS]
    widths = [width for _, width in prm.CODE_PARAMS_FIELDS]
    values = {}
    position = 4
    for name, width in reversed(list(zip(names, widths))):
        values[name] = field(word, position, width)
        position += width
    values["job_type"] = field(word, 0, 4)
    values["has_pc"] = field(word, position, 1)
    values["last_pc"] = field(word, position + 1, 11)
    values["info_count"] = field(word, position + 12, 11)
    values["crc_expected"] = field(word, position + 23, 24)
    check(word >> (position + 47) == 0, "params word has bits above slot_params_t")
    return values


def op_cost(stage, n_log2, lanes):
    if stage == n_log2 or (1 << stage) > lanes:
        return max(1, (1 << (stage - 1)) // lanes) + 2
    return 1


def walk_order(node, n_size, n_log2, lanes, fork):
    """Decided leaves in decode order and the decode cycle count from the map alone."""
    leaves = []

    def op(stage):
        return op_cost(stage, n_log2, lanes)

    def visit(v, stage):
        size = 1 << stage
        first = v * size - n_size
        kind = node[v]
        if v >= n_size:
            if kind == con.LEAF_INFO:
                leaves.append(first)
                return fork
            if kind == con.LEAF_KNOWN:
                leaves.append(first)
            return 1
        if kind == con.NODE_RATE0:
            return 2
        if kind == con.NODE_REP:
            leaves.append(first + size - 1)
            return 2 + fork
        if kind == con.NODE_RATE1:
            leaves.extend(range(first, first + size))
            return fork * size + 1
        if kind == con.NODE_SPC:
            leaves.extend(range(first + 1, first + size))
            return fork * (size - 1) + 4
        return 2 * op(stage) + visit(2 * v, stage - 1) + visit(2 * v + 1, stage - 1)

    return leaves, visit(1, n_log2) + 6


def code_from_writes(writes, lanes, fork):
    nodemap = [data for mem, address, data in sorted(writes) if mem == 0]
    infos = [data for mem, address, data in sorted(writes) if mem == 1]
    params_words = [data for mem, address, data in writes if mem == 2]
    check(len(params_words) == 1, "one params word")
    p = unpack_params(params_words[0])
    # 64 nodes of 3 bits per word
    n_size = len(nodemap) * 32
    n_log2 = n_size.bit_length() - 1
    check(n_log2 == p["n_log2"], "node map size against n_log2")
    check(all(word >> 192 == 0 for word in nodemap), "node map bits above 64 entries")

    node = np.array([field(nodemap[v // 64], 3 * (v % 64), 3) for v in range(2 * n_size)])

    # leaf entries hold the kind in bits 1:0 and a known value in bit 2
    leaf_value = (node[n_size:] >> con.LEAF_VALUE_BIT) & 1
    node[n_size:] &= (1 << con.LEAF_VALUE_BIT) - 1
    check(not leaf_value[node[n_size:] != con.LEAF_KNOWN].any(), "value bit of a leaf that is not known")

    entries = []
    for index in range(p["info_count"]):
        word = field(infos[index // 4], 40 * (index % 4), 40)
        check(word >> 39 == 0, "info entry reserved bit")
        entries.append({"column": field(word, 0, 24), "payload_idx": field(word, 24, 12),
                        "payload": field(word, 36, 1), "known": field(word, 38, 1),
                        "known_value": field(word, 37, 1)})
    leaves, cycles = walk_order(node, n_size, n_log2, lanes, fork)
    check(len(leaves) == len(entries) == p["k"], "decided bits {} entries {} K {}".format(
        len(leaves), len(entries), p["k"]))

    # entries of known leaves, in decode order
    for entry, leaf in zip(entries, leaves):
        known = int(node[n_size + leaf] == con.LEAF_KNOWN)
        check(entry["known"] == known, "known flag of the entry of leaf {}".format(leaf))
        check(entry["known_value"] == (leaf_value[leaf] if known else 0),
              "known value of the entry of leaf {}".format(leaf))
        check(entry["payload"] or not entry["known"], "known entry of leaf {} is not a payload bit".format(leaf))

    code = types.SimpleNamespace(
        n_size=n_size, n_log2=n_log2, node=node, leaf=node[n_size:], leaf_value=leaf_value,
        job_type=p["job_type"], crc_expected=p["crc_expected"], a_seg=p["a_seg"], cycles=cycles,
        info_table=entries, entry_column=np.array([entry["column"] for entry in entries]),
        entry_leaf=np.array(leaves))
    return code, p


def check_known(code, p, mask33, value33, label):
    """Known entries are exactly the payload bits of the per-segment mask, with its values."""
    for entry in code.info_table:
        index = entry["payload_idx"]
        wanted = int(bool(entry["payload"]) and index < prm.KNOWN_W + 1 and (mask33 >> index) & 1 == 1)
        if entry["known"] != wanted:
            check(False, "{} known flag of payload index {} is {} not {}".format(
                label, index, entry["known"], wanted))
            return
        if wanted and entry["known_value"] != (value33 >> index) & 1:
            check(False, "{} known value of payload index {}".format(label, index))
            return


def check_node_rules(code, p, flags, lanes, label):
    """Every shortcut mark follows the rules and no eligible node is left ordinary."""
    n_size = code.n_size
    leaf = code.leaf
    pcs = np.flatnonzero(leaf == con.LEAF_PC)
    check(bool(len(pcs)) == bool(p["has_pc"]), label + " has_pc")
    if len(pcs):
        check(pcs[-1] == p["last_pc"], label + " last_pc")
    for v in range(2, n_size):
        stage = n_size.bit_length() - 1 - (v.bit_length() - 1)
        size = 1 << stage
        first = v * size - n_size
        span = leaf[first:first + size]
        after_pc = not len(pcs) or first > pcs[-1]
        wanted = con.NODE_ORD
        if stage <= 6 and 1 << stage <= lanes:
            if flags[0] and (span == con.LEAF_FROZEN).all():
                wanted = con.NODE_RATE0
            elif flags[1] and after_pc and (span == con.LEAF_INFO).all():
                wanted = con.NODE_RATE1
            elif (flags[2] and after_pc and (span[:-1] == con.LEAF_FROZEN).all()
                  and span[-1] == con.LEAF_INFO):
                wanted = con.NODE_REP
            elif (flags[3] and after_pc and size >= 4 and span[0] == con.LEAF_FROZEN
                  and (span[1:] == con.LEAF_INFO).all()):
                wanted = con.NODE_SPC
        if code.node[v] != wanted:
            check(False, "{} node {} is {} not {}".format(label, v, code.node[v], wanted))
            return
    check(code.node[1] == con.NODE_ORD, label + " root")


def check_columns(code, p, job_type, a, e, rng, label):
    """Syndrome of a real codeword through the table is the expected residue."""
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16)) if job_type == prm.DEC_DCI else 0
    model = con.build(job_type, a, e)
    pieces = encoder.split_payload(payload, model.params, a)
    u = encoder.place_bits(model, encoder.attach_crc(job_type, pieces[0], model.crc_type, rnti))
    syndrome = 0
    for column, leaf in zip(code.entry_column, code.entry_leaf):
        if decided_bit(code, u, leaf):
            syndrome ^= int(column)
    expected = (p["crc_expected"] ^ rnti) if job_type == prm.DEC_DCI else 0
    check(syndrome == expected, label + " CRC columns")
    for entry, leaf in zip(code.info_table, code.entry_leaf):
        if entry["payload"]:
            check(pieces[0][entry["payload_idx"]] == u[leaf], label + " payload index")


def decided_bit(code, u, leaf):
    """Code bit x_j when the walk reaches the leaf inside a Rate-1 or SPC shortcut, else the u bit."""
    v = 1
    stage = code.n_log2
    while stage > 0:
        if v != 1 and code.node[v] in (con.NODE_RATE1, con.NODE_SPC):
            break
        if v != 1 and code.node[v] in (con.NODE_RATE0, con.NODE_REP):
            return u[leaf]
        stage -= 1
        v = 2 * v + ((leaf >> stage) & 1)
    if stage == 0:
        return u[leaf]
    size = 1 << stage
    first = v * size - code.n_size
    x = encoder.polar_transform(u[first:first + size])
    return x[leaf - first]


# ----------------------------------------------------------------------------
# Generators
# ----------------------------------------------------------------------------

# op(s) of the decode cycle count, P = 8 and P = 64 at N = 128
for lanes, costs in ((8, {7: 10, 6: 6, 5: 4, 4: 3, 3: 1, 1: 1}), (64, {7: 3, 6: 1, 5: 1, 1: 1})):
    for stage, cost in costs.items():
        check(op_cost(stage, 7, lanes) == cost == con.op_cost(stage, 7, lanes),
              "op({}) at P = {} is {}".format(stage, lanes, cost))
check(con.op_cost(5, 5, 8) == 4, "root of N = 32 at P = 8 pays the read latency")

root = pathlib.Path(tempfile.mkdtemp(prefix="gwcases"))
runs = [
    ("core", "handset", "all", 30), ("core", "handset", "none", 12), ("core", "smallcell", "random", 30),
    ("core", "layout", "none", 30), ("core", "layout", "random", 30),
    ("construct", "handset", "random", 40), ("construct", "smallcell", "random", 40),
    ("construct", "layout", "random", 30),
    ("core", "handset", "spc", 30), ("core", "smallcell", "spc_random", 30), ("core", "layout", "spc_random", 30),
    ("construct", "handset", "spc_random", 40), ("construct", "smallcell", "spc", 30),
    ("construct", "layout", "spc_random", 30),
    ("recovery", "handset", "all", 30), ("recovery", "smallcell", "all", 30), ("recovery", "layout", "all", 20),
    ("core", "l16", "random", 40), ("core", "l16", "spc", 30), ("construct", "l16", "spc_random", 40),
    ("recovery", "l16", "all", 20),
]

# adaptive core files, the first list sizes given after the count
runs += [
    ("core", "handset", "all", 30, "1,2,4"), ("core", "smallcell", "random", 40, "1,2,4"),
    ("core", "layout", "none", 20, "1"), ("core", "l16", "spc", 30, "1,2,3,4,8,15"),
]

# known payload bits, the generator options given after the first list sizes
runs += [
    ("core", "handset", "random", 30, "", "--known mixed --known-wrong 0.1"),
    ("core", "smallcell", "all", 30, "", "--known some --known-wrong 0.03"),
    ("core", "layout", "random", 20, "", "--known random"),
    ("core", "l16", "spc_random", 30, "", "--known some --known-wrong 0.03"),
    ("construct", "handset", "random", 40, "", "--known random"),
    ("construct", "smallcell", "spc_random", 30, "", "--known random"),
    ("construct", "l16", "spc", 30, "", "--known all"),
]


def attempt_sizes(first, list_size):
    sizes = [first or list_size]
    while sizes[-1] < list_size:
        sizes.append(min(2 * sizes[-1], list_size))
    return sizes


rng = np.random.default_rng(3)
for kind, build, shortcuts, count, *extra in runs:
    first_lists = [extra[0]] if extra and extra[0] else []
    known_options = extra[1].split() if len(extra) > 1 else []
    lanes = prm.BUILDS[build]["lanes"]
    fork = prm.BUILDS[build]["fork"]
    n_max = 1 << prm.BUILDS[build]["n_max_dec"]
    list_max = prm.BUILDS[build]["list_max"]
    list_seen = set()
    out = root / "{}_{}_{}".format(kind, build, shortcuts)
    command = [sys.executable, "-m", "gwmodel.cases", kind, "--build", build, "--count", str(count),
               "--seed", "9", "--shortcuts", shortcuts, "--out", str(out)]
    if first_lists:
        out = out.with_name(out.name + "_adaptive")
        command[-1] = str(out)
        command += ["--first-lists", first_lists[0]]
        allowed_first = [int(value) for value in first_lists[0].split(",")]
    if known_options:
        out = out.with_name(out.name + "_known")
        command[-1] = str(out)
        command += known_options
    known_jobs = 0
    endings = []
    done = subprocess.run(command, capture_output=True, text=True)
    check(done.returncode == 0, "generator {} failed: {}".format(" ".join(command[3:]), done.stderr[-500:]))
    path = out / "{}.txt".format(kind)
    seen = 0

    if kind == "core":
        for block in blocks(path, "job"):
            seen += 1
            label = "{} job {}".format(path.name, block[0][1])
            writes = [(int(w[1]), int(w[2]), int(w[3], 16)) for w in block if w[0] == "wr"]
            code, p = code_from_writes(writes, lanes, fork)
            head = block[1]
            list_size = int(head[5])
            list_seen.add(list_size)
            check(1 <= list_size <= list_max, label + " list size within LMAX")
            check(code.n_size <= n_max, label + " N within NMAX")
            rntis = tuple(int(value, 16) for value in head[8:8 + int(head[7])])
            groups = [w for w in block if w[0] == "llr"]
            check(len(groups) == code.n_size // 8, label + " group count")
            y = np.zeros(code.n_size, dtype=np.int64)
            for w in groups:
                word = int(w[2], 16)
                for lane in range(8):
                    y[8 * int(w[1]) + lane] = signed(field(word, 6 * lane, 6), 6)
            check(np.abs(y).max() <= 31, label + " channel range")
            adaptive = [[int(value) for value in w[1:]] for w in block if w[0] == "adaptive"]
            check(len(adaptive) == bool(first_lists), label + " adaptive line")
            first = adaptive[0][0] if adaptive else 0
            if first:
                check(first in allowed_first and first < list_size, label + " first list size")
            sizes = attempt_sizes(first, list_size)
            for attempt, size in enumerate(sizes, start=1):
                result = scl.ListDecoder(code, size, scl.FIXED).run(y).select(rntis)
                if result["status"] == prm.ST_OK:
                    break
            endings.append((first > 0, attempt, result["status"]))
            if adaptive:
                check(adaptive[0] == [first, size, attempt, len(sizes), code.cycles],
                      "{} adaptive {} re-derived {}".format(label, adaptive[0],
                                                            [first, size, attempt, len(sizes), code.cycles]))
            expect = [w for w in block if w[0] == "expect"][0]
            got = [result["status"], result["rnti_idx"], result["metric"], result["gap"] & 0xFFFF,
                   attempt * code.cycles + 4 * (attempt - 1), code.a_seg]
            want = [int(expect[1]), int(expect[2]), int(expect[3], 16), int(expect[4], 16),
                    int(expect[5]), int(expect[6])]
            check(got == want, "{} expect {} re-derived {}".format(label, want, got))

            # Segment 2 of a segmented job has no known leaves whatever the
            # mask, and the case file does not say which segment a job is.
            known_line = [w for w in block if w[0] == "known"]
            check(len(known_line) == 1, label + " known line")
            mask, value, mismatches = int(known_line[0][1], 16), int(known_line[0][2], 16), int(known_line[0][3])
            check(mask >> min(p["a_seg"] - p["filler"], prm.KNOWN_W) == 0, label + " mask above the payload")
            check(mismatches == result["mismatches"], "{} mismatches {} re-derived {}".format(
                label, mismatches, result["mismatches"]))
            known_jobs += bool(mask)
            mask33, value33 = prm.known_of_segment(p, mask, value)
            if p["segmented"] and not any(entry["known"] for entry in code.info_table):
                mask33 = value33 = 0
            check_known(code, p, mask33, value33, label)
            payload = int([w for w in block if w[0] == "payload"][0][1], 16)
            check(payload == sum(int(bit) << i for i, bit in enumerate(result["payload"])), label + " payload")

    elif kind == "construct":
        for block in blocks(path, "case"):
            seen += 1
            label = "{} case {}".format(path.name, block[0][1])
            req = [int(value) for value in block[1][1:10]]
            job_type, a, e = req[2], req[3], req[4]
            flags = tuple(bool(flag) for flag in req[5:9])
            check(len(flags) == 4, label + " four shortcut enables")
            writes = [(int(w[1]), int(w[2]), int(w[3], 16)) for w in block if w[0] == "wr"]
            code, p = code_from_writes(writes, lanes, fork)
            check(code.n_size <= n_max, label + " N within NMAX")
            expected_params = prm.code_params(job_type, a, e)
            check(all(p[name] == expected_params[name] for name, _ in prm.CODE_PARAMS_FIELDS),
                  label + " code params")
            check(p["job_type"] == job_type, label + " job type")
            check(len(block[1]) == (12 if known_options else 10), label + " request fields")
            mask33, value33 = (int(word, 16) for word in block[1][10:12]) if known_options else (0, 0)
            known_jobs += bool(mask33)
            check_known(code, p, mask33, value33, label)
            check(int([w for w in block if w[0] == "cycles"][0][1]) == code.cycles, label + " cycles")
            check_node_rules(code, p, flags, lanes, label)
            check_columns(code, p, job_type, a, e, rng, label)
            n_info = int((code.leaf != con.LEAF_FROZEN).sum())
            check(n_info == p["k"] + p["n_pc"], label + " information set size")

    else:
        for block in blocks(path, "case"):
            seen += 1
            label = "{} case {}".format(path.name, block[0][1])
            req = block[1]
            address, e_len, n_log2 = int(req[3], 16), int(req[4]), int(req[5])
            rm_mode, ibil, shift = int(req[6]), int(req[7]), int(req[8])
            image = {}
            for w in block:
                if w[0] == "mem":
                    beat = int(w[1], 16)
                    check(beat % 16 == 0, label + " beat alignment")
                    word = int(w[2], 16)
                    for byte in range(16):
                        image[beat + byte] = field(word, 8 * byte, 8)
            memory = np.array([signed(image[address + i], 8) for i in range(e_len)])
            check(1 << n_log2 <= n_max, label + " N within NMAX")

            # forward map from memory position to code bit, folded in memory order
            n_size = 1 << n_log2
            source = encoder.bit_selection(np.arange(n_size), e_len, rm_mode)
            if ibil:
                source = source[encoder.channel_interleaver(e_len)]
            y = np.zeros(n_size, dtype=np.int64)
            if e_len < n_size and rm_mode == prm.RM_SHORTEN:
                missing = np.setdiff1d(np.arange(n_size), source)
                y[missing] = 31
            for position, bit in enumerate(source):
                value = min(max(memory[position] >> shift, -31), 31)
                y[bit] = min(max(y[bit] + value, -31), 31)
            expects = [w for w in block if w[0] == "expect"]
            check(len(expects) == n_size // 8, label + " group count")
            for w in expects:
                word = int(w[2], 16)
                lanes = [signed(field(word, 6 * lane, 6), 6) for lane in range(8)]
                check(lanes == list(y[8 * int(w[1]):8 * int(w[1]) + 8]), "{} group {}".format(label, w[1]))

    check(seen == count, "{} holds {} of {} cases".format(path, seen, count))
    if kind == "core" and count >= 20:
        if list_max < 8:
            wanted = list_seen == set(range(1, list_max + 1))
        elif list_max == 8:
            wanted = list_seen <= {1, 2, 4, 8}
        else:
            wanted = list_seen <= set(range(1, list_max + 1)) and len(list_seen & set(range(9, list_max + 1))) >= 4
        check(wanted, "{} list sizes {}".format(path, sorted(list_seen)))
    if kind == "core" and first_lists and count >= 20:
        later = sum(1 for adaptive, attempt, status in endings if attempt > 1 and status == prm.ST_OK)
        failed = sum(1 for adaptive, attempt, status in endings if adaptive and status != prm.ST_OK)
        print("  adaptive: {} jobs, {} pass after attempt 1, {} fail every attempt".format(
            sum(1 for item in endings if item[0]), later, failed))
        check(later >= 2 and failed >= 1, "{} later passes {} and failures {}".format(path, later, failed))
    if known_options:
        check(known_jobs >= count // 8, "{} holds {} jobs with known bits".format(path, known_jobs))
    print("{} {} {}: {} cases read back{}".format(
        kind, build, shortcuts, seen, ", {} with known bits".format(known_jobs) if known_options else ""))

for text in failures[:40]:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
