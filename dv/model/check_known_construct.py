#!/usr/bin/env python3
# ============================================================================
# check_known_construct.py : known leaves, construction and entry checks
# ============================================================================

import argparse
import hashlib
import os
import sys

import numpy as np

from gwmodel import bler
from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import job
from gwmodel import params as prm

REFERENCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_zero_mask.txt")

parser = argparse.ArgumentParser()
parser.add_argument("--codes", type=int, default=600)
parser.add_argument("--decodes", type=int, default=80)
parser.add_argument("--write-reference", action="store_true",
                    help="write the zero-mask table with the model on PYTHONPATH and stop")
opts = parser.parse_args()

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def digest(*values):
    return hashlib.sha256(repr(values).encode()).hexdigest()[:16]


# ----------------------------------------------------------------------------
# Zero mask against the release 1.5 model
# ----------------------------------------------------------------------------

# The table was written by the release 1.5 model with --write-reference. The
# draws use only functions that did not change, so both runs see the same codes
# and LLRs, and the LLR digest in every decode row shows when they do not.

def zero_mask_rows(known):
    rng = np.random.default_rng(15)
    builds = [(64, 3), (64, 4), (8, 3)]
    rows = []
    for index in range(opts.codes):
        job_type = (prm.DEC_DCI, prm.DEC_PBCH, prm.DEC_UCI)[index % 3]
        if job_type == prm.DEC_PBCH:
            a, e = 32, 864
        elif job_type == prm.DEC_DCI:
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, 1800))
        else:
            a = int(np.exp(rng.uniform(np.log(12), np.log(1706))))
            e = int(rng.integers(a + 14, 8192))
        flags = tuple(bool(flag) for flag in rng.integers(0, 2, 4))
        lanes, fork = builds[index % len(builds)]
        if not prm.fields_ok(job_type, a, e):
            continue
        code = con.build(job_type, a, e, flags, lanes, fork, **known)
        words = (code.nodemap_words(), code.info_words(), code.params_word())
        rows.append("code {} {} {} {} {} {} {} {}".format(
            job_type, a, e, "".join(str(int(flag)) for flag in flags), lanes, fork, code.cycles, digest(*words)))

    for index in range(opts.decodes):
        job_type = (prm.DEC_DCI, prm.DEC_PBCH, prm.DEC_UCI)[index % 3]
        if job_type == prm.DEC_PBCH:
            a, e = 32, 864
        elif job_type == prm.DEC_DCI:
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, 700))
        else:
            a = int(rng.integers(12, 600))
            e = int(rng.integers(a + 14, 1400))
        list_size = int(rng.choice([1, 2, 4, 8, 16]))
        first_list = int(rng.choice([0, 1])) if list_size > 1 else 0
        flags = tuple(bool(flag) for flag in rng.integers(0, 2, 4))
        payload = rng.integers(0, 2, a)
        ebn0 = rng.uniform(0.0, 4.0)
        if not prm.fields_ok(job_type, a, e):
            continue
        sigma = bler.noise_sigma(ebn0, a, e)
        coded = encoder.encode(job_type, payload, e, bler.RNTI)
        memory = bler.demodulate(1.0 - 2.0 * coded + sigma * rng.standard_normal(len(coded)), sigma, 4.0)
        result = decoder.decode(job_type, memory, a, e, list_size, (bler.RNTI,), 0, flags,
                                first_list=first_list, **known)
        rows.append("decode {} {} {} {} {} {} {} {} {} {} {} {} {}".format(
            job_type, a, e, list_size, first_list, digest(memory.tolist()), result["status"], result["metric"],
            result["gap"], result["cycles"], result["attempt"], result.get("metric2", "-"),
            digest(result["payload"].tolist())))
    return rows


if opts.write_reference:
    with open(REFERENCE, "w") as handle:
        handle.write("\n".join(zero_mask_rows({})) + "\n")
    sys.exit(0)

with open(REFERENCE) as handle:
    reference = handle.read().split("\n")[:-1]
rows = zero_mask_rows({"known_mask": 0, "known_value": 0})
check(len(reference) == len(rows) and len(rows) > opts.codes // 2, "zero-mask table has {} rows, {} expected"
      .format(len(rows), len(reference)))
changed = [(old, new) for old, new in zip(reference, rows) if old != new]
for old, new in changed[:5]:
    check(False, "zero mask differs from release 1.5: {} / {}".format(old, new))
print("zero mask: {} codes and decodes, {} differ from release 1.5".format(len(rows), len(changed)))
check(not changed, "{} zero-mask rows differ".format(len(changed)))

# ----------------------------------------------------------------------------
# Repetition node of PBCH with a_0 known (design review SR-KB-2)
# ----------------------------------------------------------------------------

plain = con.build(prm.DEC_PBCH, 32, 864)
first = con.build(prm.DEC_PBCH, 32, 864, con.SHORTCUTS_ALL, con.LANES, con.COST_FORK,
                  *prm.known_of_segment(plain.params, 1, 0))
leaf_of_a0 = int(plain.info_positions[list(plain.crc_index).index(0)])
print("PBCH a_0 at leaf {}, node 94 {} -> {}, D {} -> {}".format(
    leaf_of_a0, plain.node[94], first.node[94], plain.cycles, first.cycles))
check(plain.node[94] == con.NODE_REP and first.node[94] == con.NODE_ORD, "SR-KB-2 node 94 not REP -> ORD")
check(plain.cycles == 354 and first.cycles == 361, "SR-KB-2 D {} -> {}, review gives 354 -> 361"
      .format(plain.cycles, first.cycles))
check(first.leaf[leaf_of_a0] == con.LEAF_KNOWN, "SR-KB-2 a_0 leaf not known")

for flags in (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC, con.SHORTCUTS_NONE):
    every = decoder.decode_cycles(prm.DEC_PBCH, 32, 864, flags, known_mask=0xFFFFFFFF, known_value=0)
    print("PBCH D with shortcuts {}: 0 known {}, 32 known {}".format(
        "".join(str(int(flag)) for flag in flags), decoder.decode_cycles(prm.DEC_PBCH, 32, 864, flags), every))

# ----------------------------------------------------------------------------
# Known leaves of random codes and masks
# ----------------------------------------------------------------------------

def known_entries(code):
    return [entry for entry in code.info_table if entry["known"]]


rng = np.random.default_rng(23)
cases = [(prm.DEC_PBCH, 32, 864), (prm.DEC_UCI, 12, 100), (prm.DEC_UCI, 19, 400), (prm.DEC_UCI, 1013, 2100),
         (prm.DEC_UCI, 501, 1200), (prm.DEC_UCI, 360, 1088), (prm.DEC_DCI, 12, 200), (prm.DEC_UCI, 12, 21)]
for _ in range(120):
    job_type = int(rng.choice([prm.DEC_DCI, prm.DEC_UCI]))
    a = int(rng.integers(12, 141 if job_type == prm.DEC_DCI else 1100))
    cases.append((job_type, a, int(rng.integers(a + 24, 2400))))

checked = 0
for job_type, a, e in cases:
    if not prm.fields_ok(job_type, a, e):
        continue
    checked += 1
    params = prm.code_params(job_type, a, e)
    plain = con.build(job_type, a, e, con.SHORTCUTS_SPC)
    label = "type {} A={} E={}".format(job_type, a, e)

    # mask bit 0 with value 1 marks a_0 alone, never a CRC entry (SR-KB-1)
    one = con.build(job_type, a, e, con.SHORTCUTS_SPC, con.LANES, con.COST_FORK,
                    *prm.known_of_segment(params, 1, 1))
    entries = known_entries(one)
    check(len(entries) == 1 and entries[0]["payload"] == 1 and entries[0]["known_value"] == 1,
          label + " SR-KB-1 known entries {}".format(entries))
    if entries:
        check(entries[0]["payload_idx"] == params["filler"], label + " a_0 at c = {}".format(entries[0]["payload_idx"]))
    check(all(entry["known"] == 0 for entry in one.info_table if not entry["payload"]), label + " known CRC entry")

    # a_31 of segment 1 of a segmented job with odd A sits at c = 32
    if a >= prm.KNOWN_W:
        last = con.build(job_type, a, e, con.SHORTCUTS_SPC, con.LANES, con.COST_FORK,
                         *prm.known_of_segment(params, 1 << 31, 1 << 31))
        entries = known_entries(last)
        check(len(entries) == 1 and entries[0]["payload_idx"] == 31 + params["filler"],
              label + " a_31 entries {}".format(entries))

    # random mask and value
    mask = int(rng.integers(1, 1 << min(a, prm.KNOWN_W)))
    value = int(rng.integers(0, 1 << prm.KNOWN_W))
    known = prm.known_of_segment(params, mask, value)
    code = con.build(job_type, a, e, con.SHORTCUTS_SPC, con.LANES, con.COST_FORK, *known)
    label += " mask={:#x}".format(mask)

    # same decode order and table, known flags added
    full = con.build(job_type, a, e, con.SHORTCUTS_NONE, con.LANES, con.COST_FORK, *known)
    plain_full = con.build(job_type, a, e, con.SHORTCUTS_NONE)
    check([(x["leaf"], x["payload"], x["payload_idx"]) for x in code.info_table]
          == [(x["leaf"], x["payload"], x["payload_idx"]) for x in plain.info_table], label + " decode order")
    check([dict(x, known=0, known_value=0) for x in full.info_table] == plain_full.info_table,
          label + " full-tree table")
    marked = 0
    for entry in code.info_table:
        c = entry["payload_idx"] if entry["payload"] else None
        wanted = c is not None and c >= params["filler"] and (known[0] >> c) & 1 == 1
        marked += int(wanted)
        if entry["known"] != int(wanted):
            check(False, label + " entry of leaf {} known {}".format(entry["leaf"], entry["known"]))
        if entry["known_value"] != (int(wanted) & (known[1] >> (c or 0))):
            check(False, label + " value of leaf {}".format(entry["leaf"]))
    check(marked == bin(mask).count("1"), label + " {} known entries".format(marked))

    # packed entries, bits 38 and 37
    for entry in code.info_table:
        word = con.pack_info_entry(entry)
        check(word >> 38 == entry["known"] and (word >> 37) & 1 == entry["known_value"]
              and word & ((1 << 37) - 1) == con.pack_info_entry(dict(entry, known=0, known_value=0)),
              label + " packed entry")

    # node map: leaf kind in bits 1:0, value in bit 2, no shortcut above a known leaf
    nodes = code.nodemap_words()
    for leaf in range(code.n_size):
        address, lane = divmod(code.n_size + leaf, con.NODES_PER_WR)
        stored = (nodes[address] >> (con.NODE_W * lane)) & 7
        kind = int(code.leaf[leaf])
        check(stored & 3 == kind and stored >> 2 == (code.leaf_value[leaf] if kind == con.LEAF_KNOWN else 0),
              label + " node map leaf {}".format(leaf))
        if kind == con.LEAF_KNOWN:
            check(plain.leaf[leaf] == con.LEAF_INFO, label + " known leaf {} not an information leaf".format(leaf))
            v = (code.n_size + leaf) >> 1
            while v:
                check(code.node[v] == con.NODE_ORD and code.node_class[v] == con.NODE_ORD,
                      label + " node {} above known leaf {}".format(v, leaf))
                v >>= 1
    check(int((code.leaf == con.LEAF_KNOWN).sum()) == bin(mask).count("1"), label + " known leaf count")

    # D from the table cost rule, a known leaf costs one cycle
    check(decoder.decode_cycles(job_type, a, e, con.SHORTCUTS_SPC, known_mask=mask, known_value=value)
          == code.cycles, label + " decode_cycles")
    if params["segmented"]:
        check(decoder.decode_cycles(job_type, a, e, con.SHORTCUTS_SPC, known_mask=mask, known_value=value,
                                    seg2=True) == plain.cycles, label + " segment 2 D")
    check(full.cycles == plain_full.cycles - (con.COST_FORK - con.COST_LEAF) * marked, label + " full-tree D")
print("construction: {} codes checked".format(checked))

# ----------------------------------------------------------------------------
# Per-segment forms
# ----------------------------------------------------------------------------

odd = prm.code_params(prm.DEC_UCI, 1013, 2100)
even = prm.code_params(prm.DEC_UCI, 1012, 2100)
single = prm.code_params(prm.DEC_DCI, 40, 432)
check(prm.known_of_segment(odd, 0x80000001, 0xFFFFFFFF) == (0x100000002, 0x100000002), "odd A forms")
check(prm.known_of_segment(even, 0x80000001, 0xFFFFFFFF) == (0x80000001, 0x80000001), "even A forms")
check(prm.known_of_segment(odd, 0x80000001, 0xFFFFFFFF, seg2=True) == (0, 0), "segment 2 forms")
check(prm.known_of_segment(single, 0x0000F00F, 0x12345678) == (0xF00F, 0x5008), "value outside mask")
check(prm.known_of_segment(single, 0xF, 0xF, job_type=prm.ENC_DCI) == (0, 0), "encode forms")

# ----------------------------------------------------------------------------
# Descriptor check of the mask
# ----------------------------------------------------------------------------

for job_type, a, e in ((prm.DEC_UCI, 12, 100), (prm.DEC_DCI, 12, 200), (prm.DEC_DCI, 31, 200),
                       (prm.DEC_PBCH, 32, 864), (prm.DEC_UCI, 1013, 2100), (prm.DEC_DCI, 140, 400)):
    label = "fields_ok type {} A={}".format(job_type, a)
    check(prm.fields_ok(job_type, a, e, known_mask=0), label + " zero mask")
    width = min(a, prm.KNOWN_W)
    check(prm.fields_ok(job_type, a, e, known_mask=(1 << width) - 1), label + " every payload bit")
    if a < prm.KNOWN_W:
        for bit in range(a, prm.KNOWN_W):
            check(not prm.fields_ok(job_type, a, e, known_mask=1 << bit), label + " bit {}".format(bit))
        check(not prm.fields_ok(job_type, a, e, known_mask=0xFFFFFFFF), label + " full mask")
    encode_type = job_type | prm.ENC_DCI
    if prm.fields_ok(encode_type, a, e):
        check(prm.fields_ok(encode_type, a, e, known_mask=0xFFFFFFFF), label + " encode ignores the mask")
try:
    decoder.decode(prm.DEC_UCI, np.zeros(100, dtype=np.int64), 12, 100, 1, known_mask=1 << 12)
    check(False, "decode of a mask beyond A did not raise")
except ValueError:
    pass

# descriptor and record words
words = job.descriptor_words(known_mask=0x80000001, known_value=0x7FFFFFFF)
check(words[10] == 0x80000001 and words[11] == 0x7FFFFFFF, "descriptor words 10 and 11")
check(job.descriptor_fields(words)["known_mask"] == 0x80000001, "descriptor known_mask field")
record = job.record_words(mismatches=32, mismatches2=5, metric=0xFFFFF, list_used=16)
check(record[3] == (32 << 25) | (16 << 20) | 0xFFFFF and record[6] == 5 << 25, "record words 3 and 6")
check(record[3] >> 31 == 0 and record[6] >> 31 == 0, "record bit 31")
check(job.record_fields(record)["mismatches"] == 32, "record mismatches field")

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
