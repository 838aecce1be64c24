#!/usr/bin/env python3
# ============================================================================
# gen_scenarios.py : top-level scenario files from the reference model
# ============================================================================

import argparse
import importlib
import pathlib
import sys

import numpy as np

from gwmodel import params as gwparams

# ----------------------------------------------------------------------------
# Register map and formats
# ----------------------------------------------------------------------------

REG_ID, REG_BUILD, REG_CTRL, REG_STATUS = 0x000, 0x004, 0x008, 0x00C
REG_IRQ_STATUS, REG_IRQ_MASK, REG_IRQ_COALESCE = 0x010, 0x014, 0x018
REG_ERR_STATUS, REG_ERR_DESC, REG_ERR_RESULT, REG_ERR_TAG, REG_POOL = 0x01C, 0x020, 0x024, 0x028, 0x02C
REG_CNT = {"DONE": 0x040, "CRC_FAIL": 0x044, "REJECT": 0x048, "DEADLINE": 0x04C,
           "MISS": 0x050, "BUSY0": 0x054, "BUSY1": 0x058, "SLOT": 0x05C, "BUSY2": 0x060}
REG_RING_BASE, REG_CPL_ADDR, REG_CPL_SIZE, REG_CPL_PROD, REG_CPL_CONS = 0x100, 0x180, 0x184, 0x188, 0x18C
REG_TAG_BASE = 0x200
RING_ADDR, RING_SIZE, RING_PROD, RING_CONS = 0x0, 0x4, 0x8, 0xC
TAG_ADDR, TAG_LEN, TAG_CFG, TAG_STATE = 0x0, 0x4, 0x8, 0xC

ID_VALUE = 0x47575343
RELEASE = 7
OKAY, SLVERR, DECERR = 0, 2, 3

DEC_DCI, DEC_PBCH, DEC_UCI, ENC_DCI, ENC_PBCH, ENC_UCI = 0, 1, 2, 4, 5, 6
ST_OK, ST_CRC_FAIL, ST_INVALID, ST_DEADLINE, ST_LLR_FETCH, ST_LLR_TAG, ST_MEM_ERR = range(7)

ERR_DESC_FETCH, ERR_LLR_FETCH, ERR_TAG_LEN, ERR_TAG_MEM = 1 << 0, 1 << 1, 1 << 2, 1 << 3
ERR_TAG_REARM, ERR_RESULT, ERR_ENC_MEM, ERR_REG = 1 << 4, 1 << 5, 1 << 6, 1 << 7
CTRL_CLK_ON = 1 << 5

FLAG_FIELDS, FLAG_NORECORD, FLAG_EXPIRE = 1 << 0, 1 << 1, 1 << 2
FLAG_OPTIONAL, FLAG_CYCLES, FLAG_SEGMENT, FLAG_NEVER = 1 << 3, 1 << 4, 1 << 5, 1 << 6
FLAG_ALT_TAG, FLAG_SEGTIME = 1 << 7, 1 << 8

EV_NOW, EV_AW, EV_W, EV_AR, EV_R, EV_B, EV_S = range(7)
EV_R_INNER, EV_W_INNER, EV_S_INNER = 7, 8, 9
RM_REPEAT, RM_PUNCT, RM_SHORTEN = 0, 1, 2
ID_DESC, ID_INTAKE, ID_REC, ID_ENC, ID_RESULT = range(5)

ADMIT_LATENCY = 8
JOB_SLOTS = 2
ATTEMPT_GAP = 4
LANES = 64
FAR_DEADLINE = 1 << 29
CCE_LLRS = 108

BUILDS = {
    "handset":   {"id": 1, "n_dec": 9, "n_enc": 10, "dec": (DEC_DCI, DEC_PBCH), "enc": (ENC_UCI,)},
    "smallcell": {"id": 2, "n_dec": 10, "n_enc": 9, "dec": (DEC_UCI,), "enc": (ENC_DCI, ENC_PBCH)},
    "l16":       {"id": 4, "n_dec": 10, "n_enc": 9, "dec": (DEC_UCI,), "enc": (ENC_DCI, ENC_PBCH)},
}


def ring_reg(ring, field):
    return REG_RING_BASE + 16 * ring + field


def tag_reg(tag, field):
    return REG_TAG_BASE + 16 * tag + field


def op_cost(n_log2):
    return max(1, (1 << (n_log2 - 1)) // LANES) + 2


def min_decode_cycles(n_log2):
    return 2 * op_cost(n_log2) + 10


def list_of_field(field, list_max):
    """List size that a descriptor list field stands for, 0 when it is out of range."""
    field &= 0xF
    if field == 0:
        return 16 if list_max >= 16 else 0
    return field if field <= list_max else 0


def attempt_sizes(first_list, list_size):
    if first_list == 0:
        return [list_size]
    sizes = [first_list]
    while sizes[-1] < list_size:
        sizes.append(min(2 * sizes[-1], list_size))
    return sizes


def attempt_cycles(cycles, count):
    return count * cycles + ATTEMPT_GAP * (count - 1)


def pack_bits(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    padded = np.zeros(((len(bits) + 127) // 128) * 128, dtype=np.uint8)
    padded[:len(bits)] = bits
    return [int(w) for w in np.packbits(padded, bitorder="little").view("<u4")]


def known_words(mask, value):
    # decode options of the model for descriptor words 10 and 11
    return {"known_mask": mask & 0xFFFFFFFF, "known_value": value & 0xFFFFFFFF} if mask else {}


def pack_bytes(values):
    raw = np.asarray(values, dtype=np.int8).view(np.uint8)
    padded = np.zeros(((len(raw) + 3) // 4) * 4, dtype=np.uint8)
    padded[:len(raw)] = raw
    return [int(w) for w in padded.view("<u4")]


def accumulate(first, second):
    return np.clip(first.astype(np.int32) + second.astype(np.int32), -128, 127).astype(np.int8)


# ----------------------------------------------------------------------------
# Scenario writer
# ----------------------------------------------------------------------------

class Scenario:

    def __init__(self, build, seed, spc=False, list_size=None):
        self.build = build
        self.spc = spc
        self.cfg = BUILDS[build]
        self.list_max = gwparams.BUILDS[build]["list_max"]
        self.fork = gwparams.BUILDS[build]["fork"]
        self.list_size = list_size
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.next_job = 1
        self.next_addr = 0x0100_0000
        self.shortcuts = (True, True, True, spc) if spc else (True, True, True)
        self.ring_addr = [self.alloc(64 * 4096) for _ in range(4)]
        self.cpl_addr = self.alloc(16 * 4096)
        self.tag_addr = {}
        self.generation = {}
        self.track_ids = False
        self.statuses = []
        self.adaptive = False
        self.attempt_log = []
        self.clock_on = False

    # low-level commands

    def emit(self, *fields):
        self.lines.append(" ".join(f if isinstance(f, str) else f"{int(f) & 0xFFFFFFFF:x}" for f in fields))

    def comment(self, text):
        self.lines.append(f"# {text}")

    def alloc(self, size, align=64):
        addr = (self.next_addr + align - 1) // align * align
        self.next_addr = addr + size
        return addr

    def wr(self, addr, data, strb=0xF, resp=OKAY):
        self.emit("wr", addr, data, strb, resp)

    def rd(self, addr, expect, mask=0xFFFFFFFF, resp=OKAY):
        self.emit("rd", addr, expect, mask, resp)

    def poll(self, addr, value, mask=0xFFFFFFFF, equal=True, timeout=200000):
        self.emit("poll", addr, 0 if equal else 1, value, mask, timeout)

    def wait(self, count):
        self.emit("wait", count)

    def done(self, timeout=400000):
        self.emit("done", timeout)

    def mem(self, addr, words):
        self.emit("mem", addr, len(words), *words)

    def stream(self, segment, tag, llrs, gap=10):
        self.emit("stream", segment, tag, gap, len(llrs), *pack_bytes(llrs))
        self.generation[tag] = self.generation.get(tag, 0) + 1
        return self.generation[tag]

    def gate(self, closed):
        self.emit("gate", int(closed))

    def wrgate(self, addr, data, delay, strb=0xF, resp=OKAY):
        self.emit("wrgate", addr, data, strb, resp, delay)

    def watch(self, slot, requester, low, high):
        self.emit("watch", slot, requester, low, high)

    def window(self, requester, write, low, high):
        if self.track_ids:
            self.emit("idwin", requester, int(write), low & ~15, (high + 15) & ~15)

    def reset(self, event, nth, hold):
        self.emit("reset", event, nth, hold)
        self.generation = {}

    # setup

    def start(self, slot=48000, near_wrap=False, watchdog=3_000_000):
        start = (0xFFFF_0000 + int(self.rng.integers(0, 0x8000))) if near_wrap else int(self.rng.integers(0, 1 << 32))
        self.emit("cfg", "watchdog", watchdog)
        self.emit("cfg", "timer", start, slot)
        self.emit("cfg", "irqwait", slot + 5000)

    def ctrl_value(self, enable=1, rings=0xF):
        # a three-flag setting leaves the SPC enable cleared
        rate0, rate1, rep, spc = (int(flag) for flag in tuple(self.shortcuts) + (False,) * (4 - len(self.shortcuts)))
        clock_on = CTRL_CLK_ON if self.clock_on else 0
        return enable | rate0 << 1 | rate1 << 2 | rep << 3 | spc << 4 | clock_on | rings << 8

    def setup(self, shortcuts=(True, True, True), ring_sizes=(64, 64, 64, 64), cpl_size=256, coalesce=1, rings=0xF):
        # --spc adds the SPC enable to the shortcuts of the scenario
        self.shortcuts = tuple(shortcuts) + ((True,) if self.spc and len(shortcuts) < 4 else ())
        for ring, size in enumerate(ring_sizes):
            self.emit("ring", ring, self.ring_addr[ring], size)
            self.window(ID_DESC, False, self.ring_addr[ring], self.ring_addr[ring] + 64 * size)
        self.emit("cpl", self.cpl_addr, cpl_size)
        self.window(ID_RESULT, True, self.cpl_addr, self.cpl_addr + 16 * cpl_size)
        self.wr(REG_IRQ_COALESCE, coalesce)
        self.wr(REG_IRQ_MASK, 3)
        self.wr(REG_CTRL, self.ctrl_value(rings=rings))

    def arm(self, tag, length, accumulate=False, addr=None):
        if addr is None:
            addr = self.alloc(8192 + 64)
        self.tag_addr[tag] = addr
        self.window(ID_INTAKE, False, addr, addr + length)
        self.window(ID_INTAKE, True, addr, addr + length)
        self.wr(tag_reg(tag, TAG_ADDR), addr)
        self.wr(tag_reg(tag, TAG_LEN), length)
        self.wr(tag_reg(tag, TAG_CFG), (1 << 31) | int(accumulate))
        return addr

    # jobs

    def random_list(self):
        return int(self.rng.integers(1, self.list_max + 1))

    def job_id(self):
        value = self.next_job
        self.next_job += 1
        return value

    def descriptor(self, job_type, job_id, a, e, list_size=0, tag=None, gen=0, shift=0, rntis=(), deadline=FAR_DEADLINE,
                   in_addr=0, result_addr=0, out_addr=0, rnti_count=None, first_list=0, known_mask=0, known_value=0):
        rnti_list = list(rntis) + [0] * (4 - len(rntis))
        if rnti_count is None:
            rnti_count = len(rntis)
        words = [0] * 16
        words[0] = ((job_type & 0xF) | (list_size & 0xF) << 4 | (tag is not None) << 8 | ((tag or 0) & 0xF) << 9
                    | (gen & 0xFF) << 16 | (shift & 7) << 24 | (first_list & 0xF) << 28)
        words[1] = (a & 0x7FF) | (e & 0x3FFF) << 16
        words[2] = (job_id & 0xFFFF) | (rnti_count & 7) << 16
        words[3] = deadline & 0xFFFFFFFF
        words[4], words[5], words[6] = in_addr, result_addr, out_addr
        words[8] = rnti_list[0] | rnti_list[1] << 16
        words[9] = rnti_list[2] | rnti_list[3] << 16
        words[10], words[11] = known_mask & 0xFFFFFFFF, known_value & 0xFFFFFFFF
        return words

    def expect(self, job_id, status, flags=0, result=None, cycles=0, bound=0, bits=None):
        result = result or {}
        self.statuses.append(status)
        words = pack_bits(bits) if bits is not None else []
        nbits = len(bits) if bits is not None else 0
        self.emit("exp", job_id, status, flags, result.get("rnti_idx", 0), result.get("metric", 0),
                  result.get("gap", 0) & 0xFFFF, cycles, result.get("metric2", 0), result.get("gap2", 0) & 0xFFFF,
                  result.get("cycles2", 0), bound, nbits, *words)

    def post(self, ring, words, relative=True, kick=True):
        self.emit("post", ring, int(relative), int(kick), *words)

    def codeword(self, job_type, a, e, rnti=0, payload=None):
        from gwmodel import encoder
        if payload is None:
            payload = self.rng.integers(0, 2, a)
        return payload, np.asarray(encoder.encode(job_type | 4, payload, e, rnti=rnti), dtype=np.int64)

    def channel(self, bits, snr_db=4.0, amplitude=12.0):
        sigma = 10 ** (-snr_db / 20)
        received = (1 - 2 * np.asarray(bits, dtype=np.float64)) + sigma * self.rng.standard_normal(len(bits))
        return np.clip(np.round(received * amplitude), -128, 127).astype(np.int8)

    def noisy_job(self, job_type, a, e, snr_db=4.0, rnti=0):
        payload, bits = self.codeword(job_type, a, e, rnti=rnti)
        return payload, self.channel(bits, snr_db, float(self.rng.uniform(6, 30)))

    def decode(self, job_type, a, e, list_size=8, ring=0, llrs=None, rntis=(), shift=0, tag=None, gen=0,
               deadline=FAR_DEADLINE, relative=True, kick=True, status=None, in_addr=None, snr_db=4.0, flags=0,
               bound=0, rnti_count=None, result_addr=None, post=True, before_post=None, alternatives=(),
               first_list=0, once=False, known_mask=0, known_value=0):
        job_id = self.job_id()
        if job_type == DEC_DCI and not rntis:
            rntis = (int(self.rng.integers(1, 0xFFF0)),)
        if llrs is None and status not in (ST_INVALID,):
            _, llrs = self.noisy_job(job_type, a, e, snr_db, rnti=rntis[0] if rntis else 0)
        if in_addr is None:
            in_addr = self.alloc(max(e, 16))
            if tag is None and llrs is not None:
                self.mem(in_addr, pack_bytes(llrs))
        if result_addr is None:
            result_addr = self.alloc(32 + 16 * ((a + 127) // 128))
        self.window(ID_REC, False, in_addr, in_addr + e)
        self.window(ID_RESULT, True, result_addr, result_addr + 32 + 16 * ((a + 127) // 128))
        words = self.descriptor(job_type, job_id, a, e, list_size, tag, gen, shift, rntis, deadline, in_addr,
                                result_addr, rnti_count=rnti_count, first_list=first_list, known_mask=known_mask,
                                known_value=known_value)
        known = known_words(known_mask, known_value)
        if status is None:
            from gwmodel import decoder
            # release 1.2 scenarios keep the call without the first list size, and
            # a job expected to run once at L is decoded as a fixed-list job
            model_first = 0 if once else first_list
            adaptive = {"first_list": model_first} if model_first else {}
            result = decoder.decode(job_type, np.asarray(llrs, dtype=np.int8), a, e, list_size, list(rntis),
                                    llr_shift=shift, shortcuts=self.shortcuts, fork=self.fork, **adaptive, **known)
            result = {key: (int(value) if np.isscalar(value) else value) for key, value in result.items()}
            code = gwparams.code_params(job_type, a, e)
            self.check_fork_cost(job_type, a, e, code, result["cycles"], known)
            extra = FLAG_FIELDS | (FLAG_SEGMENT if code["segmented"] else 0)
            self.expect(job_id, result["status"], extra | flags, result, result["cycles"], bound,
                        bits=np.asarray(result["payload"], dtype=np.uint8))
            self.mismatches(job_id, result, known)
            if alternatives:
                if known:
                    raise RuntimeError(f"job {job_id}: alternatives are not drawn for known bits")
                self.alternatives(job_id, job_type, llrs, a, e, list_size, rntis, shift, result, alternatives)
            if self.adaptive or first_list:
                self.attempts(job_id, job_type, llrs, a, e, list_size, rntis, shift, model_first, result, known)
        else:
            self.expect(job_id, status, flags, bound=bound)
            if self.adaptive or first_list:
                self.emit("adapt", job_id, 0, 0, 0, 0, 0)
        if before_post:
            before_post(words)
        if post:
            self.post(ring, words, relative, kick)
        return job_id, words

    def attempts(self, job_id, job_type, llrs, a, e, list_size, rntis, shift, first_list, result, known=None):
        # The model's attempts are redone here as fixed-list decodes, each
        # segment stopping at its first pass, before the record is trusted.
        from gwmodel import decoder
        sizes = attempt_sizes(first_list, list_size)
        code = gwparams.code_params(job_type, a, e)
        fixed = [decoder.decode(job_type, np.asarray(llrs, dtype=np.int8), a, e, size, list(rntis),
                                llr_shift=shift, shortcuts=self.shortcuts, fork=self.fork, **(known or {}))
                 for size in sizes]
        segments = 2 if code["segmented"] else 1
        ends = []
        for index in range(segments):
            passing = [k for k, run in enumerate(fixed) if int(run["segments"][index]["status"]) == ST_OK]
            last = passing[0] if passing else len(sizes) - 1
            ends.append(last)
            model = result["segments"][index] if "segments" in result else None
            if model is None or int(model["list_used"]) != sizes[last] or int(model["attempt"]) != last + 1:
                raise RuntimeError(f"job {job_id}: model attempts disagree with fixed-list decodes "
                                   f"(segment {index + 1}, sizes {sizes}, attempt {last + 1})")
            for field in ("status", "rnti_idx", "metric", "gap") + (("mismatches",) if known else ()):
                if int(model[field]) != int(fixed[last]["segments"][index][field]):
                    raise RuntimeError(f"job {job_id}: model {field} differs from the decode at L = {sizes[last]}")
        if first_list and int(result["worst"]) != attempt_cycles(int(result["cycles"]), len(sizes)):
            raise RuntimeError(f"job {job_id}: model D_w {result['worst']} for D = {result['cycles']}")
        second = ends[1] if segments == 2 else 0
        self.emit("adapt", job_id, sizes[ends[0]], sizes[second] if segments == 2 else 0, ends[0] + 1,
                  second + 1 if segments == 2 else 0, len(sizes))
        self.attempt_log.append((job_id, len(sizes), ends[0] + 1, int(result["status"])))
        return ends

    def check_fork_cost(self, job_type, a, e, code, cycles, known=None):
        # Every information bit takes one fork, so each added fork cycle costs
        # K cycles per segment. A known leaf takes no fork and costs one cycle
        # in every build.
        from gwmodel import decoder
        if self.fork == 3:
            return
        known = known or {}
        forks = code["k"] - bin(known.get("known_mask", 0)).count("1")
        base = decoder.decode_cycles(job_type, a, e, self.shortcuts, fork=3, **known)
        if cycles - base != (self.fork - 3) * forks:
            raise RuntimeError(f"model decode time {cycles} at fork {self.fork} is not {base} + "
                               f"{self.fork - 3} x {forks} (K = {code['k']}) for type {job_type} A={a} E={e}")

    def mismatches(self, job_id, result, known):
        # records of jobs without known bits must read 0, which the testbench takes as its default
        counts = (int(result.get("mismatches", 0)), int(result.get("mismatches2", 0)))
        if known:
            self.emit("known", job_id, int(result["mismatches"]), int(result.get("mismatches2", 0)))
        elif counts != (0, 0):
            raise RuntimeError(f"job {job_id}: model counts mismatches {counts} without known bits")

    def alternatives(self, job_id, job_type, llrs, a, e, list_size, rntis, shift, main, settings):
        # results under other shortcut enables, each segment on its own
        from gwmodel import decoder
        code = gwparams.code_params(job_type, a, e)
        runs = [main] + [decoder.decode(job_type, np.asarray(llrs, dtype=np.int8), a, e, list_size, list(rntis),
                                        llr_shift=shift, shortcuts=setting, fork=self.fork)
                         for setting in settings]
        if code["segmented"]:
            picks = [(first["segments"][0], second["segments"][1])
                     for i, first in enumerate(runs) for j, second in enumerate(runs) if (i, j) != (0, 0)]
        else:
            picks = [(run["segments"][0],) for run in runs[1:]]
        emitted = set()
        for pieces in picks:
            first = pieces[0]
            status, payload = int(first["status"]), np.asarray(first["payload"], dtype=np.uint8)
            metric2 = gap2 = cycles2 = 0
            if code["segmented"]:
                second = pieces[1]
                both_ok = all(int(piece["status"]) == ST_OK for piece in pieces)
                status = ST_OK if both_ok else ST_CRC_FAIL
                payload = np.concatenate([payload[code["filler"]:], np.asarray(second["payload"], dtype=np.uint8)])
                metric2, gap2, cycles2 = int(second["metric"]), int(second["gap"]), int(second["cycles"])
            fields = (status, int(first["rnti_idx"]), int(first["metric"]), int(first["gap"]) & 0xFFFF,
                      int(first["cycles"]), metric2, gap2 & 0xFFFF, cycles2, len(payload), *pack_bits(payload))
            if fields not in emitted:
                emitted.add(fields)
                self.emit("alt", job_id, *fields)

    def encode(self, job_type, a, e, ring=0, rnti=0, deadline=FAR_DEADLINE, relative=True, kick=True, status=None,
               payload=None, out_offset=0, flags=0, before_post=None, bits=None):
        job_id = self.job_id()
        if payload is None:
            payload = self.rng.integers(0, 2, a)
        in_addr = self.alloc(max(16, (a + 7) // 8))
        out_addr = self.alloc(16 * ((e + 127) // 128) + 16) + out_offset
        result_addr = self.alloc(32)
        self.mem(in_addr, pack_bits(payload))
        self.window(ID_ENC, False, in_addr, in_addr + max(16, (a + 7) // 8))
        self.window(ID_ENC, True, out_addr, out_addr + (e + 7) // 8)
        self.window(ID_RESULT, True, result_addr, result_addr + 32)
        words = self.descriptor(job_type, job_id, a, e, 0, None, 0, 0, (rnti,), deadline, in_addr, result_addr,
                                out_addr)
        if status is None:
            from gwmodel import encoder
            if bits is None:
                bits = encoder.encode(job_type, payload, e, rnti=rnti)
            bits = np.asarray(bits, dtype=np.uint8)
            self.expect(job_id, ST_OK, FLAG_CYCLES | flags, cycles=encoder.enc_cycles(job_type, a, e), bits=bits)
        else:
            self.expect(job_id, status, flags)
        if before_post:
            before_post(words)
        self.post(ring, words, relative, kick)
        return job_id, words, payload

    def finish(self, err_allow=0):
        self.emit("cfg", "errallow", err_allow)
        self.done()
        self.rd(REG_CNT["MISS"], 0)
        self.emit("end")

    def write(self, path):
        path.write_text("\n".join(self.lines) + "\n")


# ----------------------------------------------------------------------------
# Code choices
# ----------------------------------------------------------------------------

def pick_code(sc, job_type, n_log2, a_range, e_range, tries=4000):
    for _ in range(tries):
        a = int(sc.rng.integers(a_range[0], a_range[1] + 1))
        e = int(sc.rng.integers(e_range[0], e_range[1] + 1))
        if not gwparams.fields_ok(job_type, a, e, 1, 1, sc.build):
            continue
        if gwparams.code_params(job_type, a, e)["n_log2"] == n_log2:
            return a, e
    raise RuntimeError(f"no code of type {job_type} with N = 2^{n_log2}")


def dci_code(sc, n_log2):
    return pick_code(sc, DEC_DCI, n_log2, (12, 140), (1 << (n_log2 - 1), min(2 << n_log2, 1728)))


def uci_code(sc, n_log2, a_range=(12, 359)):
    return pick_code(sc, DEC_UCI, n_log2, a_range, (1 << (n_log2 - 1), min(2 << n_log2, 1087)))


def random_decode(sc, ring=None, n_log2=None, list_size=None, snr_db=None, **extra):
    ring = int(sc.rng.integers(0, 4)) if ring is None else ring
    list_size = sc.random_list() if list_size is None else list_size
    snr_db = float(sc.rng.choice([0.0, 2.0, 4.0, 8.0])) if snr_db is None else snr_db
    shift = int(sc.rng.choice([0, 0, 1, 2]))
    if sc.build == "handset":
        if sc.rng.random() < 0.15:
            return sc.decode(DEC_PBCH, 32, 864, list_size, ring, snr_db=snr_db, shift=shift, **extra)
        n_log2 = int(sc.rng.integers(6, 10)) if n_log2 is None else n_log2
        a, e = dci_code(sc, n_log2)
        rntis = [int(x) for x in sc.rng.integers(1, 0xFFFF, int(sc.rng.integers(1, 5)))]
        true_rnti = rntis[int(sc.rng.integers(0, len(rntis)))] if sc.rng.random() < 0.8 else 0x1234
        _, llrs = sc.noisy_job(DEC_DCI, a, e, snr_db, rnti=true_rnti)
        return sc.decode(DEC_DCI, a, e, list_size, ring, llrs=llrs, rntis=rntis, shift=shift, **extra)
    n_log2 = int(sc.rng.integers(5, 11)) if n_log2 is None else n_log2
    a, e = uci_code(sc, n_log2)
    return sc.decode(DEC_UCI, a, e, list_size, ring, snr_db=snr_db, shift=shift, **extra)


def random_encode(sc, ring=None, **extra):
    ring = int(sc.rng.integers(0, 4)) if ring is None else ring
    if sc.build == "handset":
        a = int(sc.rng.integers(12, 400))
        e = int(sc.rng.integers(max(a + 30, 64), 2000))
        while not gwparams.fields_ok(ENC_UCI, a, e, 1, 1, sc.build):
            e += 64
        return sc.encode(ENC_UCI, a, e, ring, **extra)
    if sc.rng.random() < 0.3:
        return sc.encode(ENC_PBCH, 32, 864, ring, **extra)
    a = int(sc.rng.integers(12, 141))
    e = int(sc.rng.integers(a + 40, 1729))
    return sc.encode(ENC_DCI, a, e, ring, rnti=int(sc.rng.integers(1, 0xFFFF)), **extra)


def long_decode(sc, ring=1, **kwargs):
    if sc.build == "handset":
        return sc.decode(DEC_DCI, 140, 864, 8, ring, **kwargs)
    return sc.decode(DEC_UCI, 501, 1024, sc.list_max, ring, **kwargs)


def short_decode(sc, ring=1, list_size=8, **kwargs):
    if sc.build == "handset":
        return sc.decode(DEC_DCI, 12, 64, list_size, ring, **kwargs)
    return sc.decode(DEC_UCI, 12, 32, list_size, ring, **kwargs)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------

def build_value(sc):
    cfg = sc.cfg
    cores = gwparams.BUILDS[sc.build]["cores"]
    return (cfg["id"] | cfg["n_dec"] << 4 | cfg["n_enc"] << 8 | cores << 12 | (sc.list_max & 0xF) << 16 | LANES << 20
            | RELEASE << 28)


def scenario_registers(sc):
    sc.start(slot=1 << 24)
    build = build_value(sc)

    sc.comment("identity and reset values")
    sc.rd(REG_ID, ID_VALUE)
    sc.rd(REG_BUILD, build)
    sc.rd(REG_CTRL, 0)
    sc.rd(REG_STATUS, 0x10, 0x1F1F)
    for addr in (REG_IRQ_STATUS, REG_IRQ_MASK, REG_IRQ_COALESCE, REG_ERR_STATUS, REG_ERR_DESC, REG_ERR_RESULT,
                 REG_ERR_TAG, REG_POOL, *REG_CNT.values()):
        sc.rd(addr, 0)
    for ring in range(4):
        for field in (RING_ADDR, RING_SIZE, RING_PROD, RING_CONS):
            sc.rd(ring_reg(ring, field), 0)
    for addr in (REG_CPL_ADDR, REG_CPL_SIZE, REG_CPL_PROD, REG_CPL_CONS):
        sc.rd(addr, 0)
    for tag in range(16):
        for field in (TAG_ADDR, TAG_LEN, TAG_CFG, TAG_STATE):
            sc.rd(tag_reg(tag, field), 0)

    sc.comment("unmapped offsets")
    for addr in (0x030, 0x034, 0x03C, 0x064, 0x0FC, 0x140, 0x17C, 0x190, 0x1FC, 0x300, 0x7F0, 0xFFC):
        sc.rd(addr, 0, resp=SLVERR)
        sc.wr(addr, 0xFFFFFFFF, resp=SLVERR)

    sc.comment("read-only registers ignore writes")
    sc.wr(REG_ID, 0)
    sc.rd(REG_ID, ID_VALUE)
    sc.wr(REG_BUILD, 0)
    sc.rd(REG_BUILD, build)
    sc.wr(REG_STATUS, 0xFFFFFFFF)
    sc.rd(REG_STATUS, 0x10, 0x1F1F)
    sc.wr(ring_reg(2, RING_CONS), 0x5)
    sc.rd(ring_reg(2, RING_CONS), 0)
    sc.wr(REG_CPL_PROD, 0x7)
    sc.rd(REG_CPL_PROD, 0)

    sc.comment("byte strobes")
    sc.wr(REG_CTRL, 0xFFFFFFFF, strb=0x2)
    sc.rd(REG_CTRL, 0xF00, 0xF2F)
    sc.wr(REG_CTRL, 0x0000000E, strb=0x1)
    sc.rd(REG_CTRL, 0xF0E, 0xF2F)
    sc.wr(REG_CTRL, 0, strb=0x2)
    sc.rd(REG_CTRL, 0x00E, 0xF2F)
    sc.wr(REG_CTRL, 0x0000002E, strb=0x1)
    sc.rd(REG_CTRL, 0x02E, 0xF2F)
    sc.wr(REG_CTRL, 0xFFFFFFDF, strb=0x2)
    sc.rd(REG_CTRL, 0xF2E, 0xF2F)
    sc.wr(REG_CTRL, 0x0000000E, strb=0x1)
    sc.rd(REG_CTRL, 0xF0E, 0xF2F)
    sc.wr(REG_CTRL, 0)
    sc.wr(ring_reg(1, RING_ADDR), 0x12345640, strb=0xC)
    sc.rd(ring_reg(1, RING_ADDR), 0x12340000, 0xFFFFFFC0)
    sc.wr(ring_reg(1, RING_ADDR), 0xABCDEF80, strb=0x3)
    sc.rd(ring_reg(1, RING_ADDR), 0x1234EF80, 0xFFFFFFC0)
    sc.wr(tag_reg(3, TAG_ADDR), 0xA5A5A5A0, strb=0x5)
    sc.rd(tag_reg(3, TAG_ADDR), 0x00A500A0, 0xFFFFFFF0)
    sc.wr(REG_IRQ_COALESCE, 0x12345678, strb=0x1)
    sc.rd(REG_IRQ_COALESCE, 0x78, 0xFF)
    sc.wr(REG_IRQ_COALESCE, 0)

    sc.comment("configuration write while enabled sets ERR_REG")
    sc.wr(REG_IRQ_MASK, 3)
    sc.rd(REG_IRQ_MASK, 3, 0x3)
    sc.wr(ring_reg(0, RING_SIZE), 8)
    sc.wr(REG_CTRL, 1 << 8)
    sc.wr(ring_reg(0, RING_SIZE), 16)
    sc.wr(ring_reg(0, RING_ADDR), 0x40000)
    sc.rd(ring_reg(0, RING_SIZE), 8)
    sc.rd(ring_reg(0, RING_ADDR), 0)
    sc.wait(4)
    sc.rd(REG_ERR_STATUS, ERR_REG)
    sc.rd(REG_IRQ_STATUS, 0x2)
    sc.emit("irq", 1)
    sc.wr(REG_ERR_STATUS, ERR_REG)
    sc.rd(REG_ERR_STATUS, 0)
    sc.emit("irq", 1)
    sc.wr(REG_IRQ_STATUS, 0x2)
    sc.rd(REG_IRQ_STATUS, 0)
    sc.wait(2)
    sc.emit("irq", 0)

    sc.comment("masked error cause")
    sc.wr(REG_IRQ_MASK, 1)
    sc.wr(REG_CTRL, 1)
    sc.wr(REG_CPL_SIZE, 16)
    sc.wait(4)
    sc.rd(REG_CPL_SIZE, 0)
    sc.rd(REG_IRQ_STATUS, 0x2)
    sc.emit("irq", 0)
    sc.wr(REG_ERR_STATUS, 0xFF)
    sc.wr(REG_IRQ_STATUS, 0x3)
    sc.wr(REG_CTRL, 0)
    sc.wr(REG_IRQ_MASK, 0)

    sc.comment("counters clear on write")
    sc.emit("cfg", "timer", 0xFFFFFF00, 500)
    sc.poll(REG_CNT["SLOT"], 0, 0xFFFFFFFC, equal=False, timeout=20000)
    sc.wr(REG_CNT["SLOT"], 0x1234)
    sc.rd(REG_CNT["SLOT"], 0, 0xFFFFFFFE)
    sc.emit("cfg", "timer", 0x100, 1 << 24)

    sc.comment("one rejected job through the counters")
    sc.setup()
    sc.decode(15, 20, 100, 1, 0, status=ST_INVALID)
    sc.done()
    sc.rd(REG_CNT["REJECT"], 1)
    sc.rd(REG_CNT["DONE"], 0)
    sc.wr(REG_CNT["REJECT"], 0)
    sc.rd(REG_CNT["REJECT"], 0)
    sc.poll(REG_STATUS, 0x10, 0x1F1F)
    sc.rd(REG_POOL, 0)

    sc.comment("completion coalescing, threshold 4 then a slot strobe")
    sc.emit("cpause", 1)
    sc.wait(200)
    sc.wr(REG_IRQ_COALESCE, 4)
    sc.wr(REG_IRQ_STATUS, 0x3)
    for count in range(1, 6):
        sc.decode(15, 20, 100, 1, 0, status=ST_INVALID)
        sc.poll(REG_CPL_PROD, 1 + count, timeout=20000)
        sc.wait(20)
        sc.rd(REG_IRQ_STATUS, 1 if count == 4 else 0, 0x1)
        if count == 4:
            sc.wr(REG_IRQ_STATUS, 0x1)
    sc.emit("cfg", "timer", 0x200, 3000)
    sc.wait(3500)
    sc.rd(REG_IRQ_STATUS, 1, 0x1)
    sc.emit("cfg", "timer", 0x300, 1 << 24)
    sc.emit("cpause", 0)
    sc.finish(err_allow=ERR_REG)


# ----------------------------------------------------------------------------
# Decodes and round trips
# ----------------------------------------------------------------------------

def scenario_decode(sc, shortcuts):
    sc.start()
    sc.setup(shortcuts=shortcuts)
    if sc.build == "handset":
        sizes = range(6, 10)
    else:
        sizes = range(5, 11)
    for n_log2 in sizes:
        for list_size in range(1, sc.list_max + 1):
            random_decode(sc, n_log2=n_log2, list_size=list_size)
    job_type = DEC_DCI if sc.build == "handset" else DEC_UCI
    sc.comment("E on both sides of the puncture and shorten boundary")
    for a in (30, 60, 100):
        k = gwparams.code_params(job_type, a, 400)["k"]
        edge = -(-16 * k // 7)
        for e in (edge - 1, edge):
            code = gwparams.code_params(job_type, a, e)
            if e < 1 << code["n_log2"] and gwparams.fields_ok(job_type, a, e, 1, 1, sc.build):
                sc.decode(job_type, a, e, 8, 0, snr_db=4.0, rntis=(0x77,) if job_type == DEC_DCI else ())
    if sc.build == "handset":
        sc.comment("each RNTI list entry matching")
        rntis = (0x1001, 0x2002, 0x3003, 0x4004)
        for index in range(4):
            _, llrs = sc.noisy_job(DEC_DCI, 50, 300, 6.0, rnti=rntis[index])
            sc.decode(DEC_DCI, 50, 300, 4, 1, llrs=llrs, rntis=rntis)
        for list_size in (1, 2, 4, 8):
            sc.decode(DEC_PBCH, 32, 864, list_size, int(sc.rng.integers(0, 4)),
                      snr_db=float(sc.rng.choice([1.0, 4.0])))
    sc.finish()


def py3gpp_downlink(job_type, payload, e, rnti):
    import py3gpp
    payload = np.asarray(payload, dtype=np.int64)
    if job_type in (DEC_DCI, ENC_DCI):
        padded = np.concatenate([np.ones(24, dtype=np.int64), payload])
        crc_input = np.asarray(py3gpp.nrCRCEncode(padded, "24C", mask=rnti), dtype=np.int64).ravel()[24:]
    else:
        crc_input = np.asarray(py3gpp.nrCRCEncode(payload, "24C"), dtype=np.int64).ravel()
    coded = py3gpp.nrPolarEncode(crc_input, e, nmax=9, iil=True)
    return np.asarray(py3gpp.nrRateMatchPolar(coded, len(crc_input), e), dtype=np.int64)


def check_against_py3gpp(sc, job_type, payload, e, rnti):
    from gwmodel import encoder
    reference = py3gpp_downlink(job_type, payload, e, rnti)
    model = np.asarray(encoder.encode(job_type | 4, payload, e, rnti=rnti), dtype=np.int64)
    if not np.array_equal(reference, model):
        raise RuntimeError(f"model encoder differs from py3gpp for type {job_type} A={len(payload)} E={e}")
    return reference


def scenario_py3gpp(sc):
    sc.start()
    sc.setup()
    dci_cases = [(40, 576), (70, 864), (100, 1024), (140, 1728), (12, 864)]
    if sc.build == "handset":
        sc.comment("py3gpp codewords decoded by the block")
        for a, e in dci_cases:
            rnti = int(sc.rng.integers(1, 0xFFFF))
            payload = sc.rng.integers(0, 2, a)
            bits = check_against_py3gpp(sc, DEC_DCI, payload, e, rnti)
            llrs = sc.channel(bits, snr_db=30.0, amplitude=20.0)
            check_clean_decode(sc, DEC_DCI, llrs, a, e, [rnti], payload)
            sc.decode(DEC_DCI, a, e, 8, 0, llrs=llrs, rntis=(rnti,))
        for _ in range(2):
            payload = sc.rng.integers(0, 2, 32)
            bits = check_against_py3gpp(sc, DEC_PBCH, payload, 864, 0)
            llrs = sc.channel(bits, snr_db=30.0, amplitude=20.0)
            check_clean_decode(sc, DEC_PBCH, llrs, 32, 864, [], payload)
            sc.decode(DEC_PBCH, 32, 864, 8, 1, llrs=llrs)
        sc.comment("UCI encoded by the block, checked against the model")
        for a, e in ((12, 64), (19, 300), (20, 120), (64, 500), (200, 1000), (400, 1200), (1013, 2100)):
            sc.encode(ENC_UCI, a, e, 2)
    else:
        sc.comment("DCI and PBCH encoded by the block, model checked against py3gpp")
        for a, e in dci_cases:
            rnti = int(sc.rng.integers(1, 0xFFFF))
            payload = sc.rng.integers(0, 2, a)
            check_against_py3gpp(sc, ENC_DCI, payload, e, rnti)
            sc.encode(ENC_DCI, a, e, 0, rnti=rnti, payload=payload)
        for _ in range(2):
            payload = sc.rng.integers(0, 2, 32)
            check_against_py3gpp(sc, ENC_PBCH, payload, 864, 0)
            sc.encode(ENC_PBCH, 32, 864, 1, payload=payload)
        sc.comment("model UCI codewords decoded by the block on a clean channel")
        for a, e in ((12, 64), (19, 400), (40, 200), (200, 1000), (400, 1200)):
            payload, bits = sc.codeword(DEC_UCI, a, e)
            llrs = sc.channel(bits, snr_db=30.0, amplitude=20.0)
            check_clean_decode(sc, DEC_UCI, llrs, a, e, [], payload)
            sc.decode(DEC_UCI, a, e, 8, 2, llrs=llrs)
    sc.finish()


def check_clean_decode(sc, job_type, llrs, a, e, rntis, payload):
    from gwmodel import decoder
    result = decoder.decode(job_type, llrs, a, e, 8, rntis, shortcuts=sc.shortcuts, fork=sc.fork)
    if int(result["status"]) != ST_OK or not np.array_equal(np.asarray(result["payload"]) & 1, payload & 1):
        raise RuntimeError(f"model does not decode a clean codeword of type {job_type} A={a} E={e}")


def scenario_spc_dci(sc):
    if sc.build != "handset":
        raise RuntimeError("the SR-SPC-1 DCI code needs the handset build")
    sc.start()
    sc.setup(shortcuts=(True, True, True, True))
    sc.comment("DCI A=140 E=864 (K=164, N=512, repetition) with the SPC shortcut on")
    for list_size in range(1, 9):
        for snr_db in (8.0, 1.0):
            rntis = tuple(int(x) for x in sc.rng.integers(1, 0xFFFF, 2))
            _, llrs = sc.noisy_job(DEC_DCI, 140, 864, snr_db, rnti=rntis[list_size % 2])
            sc.decode(DEC_DCI, 140, 864, list_size, list_size % 4, llrs=llrs, rntis=rntis)
    sc.finish()


def scenario_sr1(sc):
    sc.start()
    sc.setup()
    code = gwparams.code_params(ENC_UCI, 200, 1000)
    if code["n_log2"] != 10:
        raise RuntimeError("A=200, E=1000 does not give N=1024")
    for _ in range(3):
        sc.encode(ENC_UCI, 200, 1000, 0)
    sc.encode(ENC_UCI, 300, 1700, 1)
    sc.finish()


def scenario_uci(sc):
    # --list puts every job at one list size
    def pick():
        return sc.list_size or sc.random_list()

    sc.start()
    sc.setup()
    sc.comment("parity-check payloads, with and without the row-weight bit")
    for a, e in ((12, 40), (15, 100), (19, 180), (12, 250), (17, 400), (19, 1000)):
        sc.decode(DEC_UCI, a, e, pick(), 0, snr_db=3.0)
    sc.comment("CRC-11 payloads")
    for _ in range(8):
        n_log2 = int(sc.rng.integers(6, 11))
        a, e = uci_code(sc, n_log2, (20, 359))
        sc.decode(DEC_UCI, a, e, pick(), 1, snr_db=float(sc.rng.choice([1.0, 3.0, 6.0])))
    sc.comment("segmented payloads, odd A carries a filler bit")
    for a, e in ((360, 1088), (401, 1300), (500, 2000), (1013, 2200), (1706, 4000)):
        sc.decode(DEC_UCI, a, e, sc.list_size or 8, 2, snr_db=4.0)
    sc.finish()


def scenario_n1024(sc):
    sc.start()
    sc.setup()
    code = gwparams.code_params(DEC_UCI, 501, 1024)
    if code["n_log2"] != 10 or code["k"] != 512:
        raise RuntimeError("A=501, E=1024 is not a rate-1/2 N=1024 code")
    # in the L=16 build the same code runs at L = 16 and again at L = 8
    list_sizes = (sc.list_size,) if sc.list_size else (16, 8) if sc.list_max >= 16 else (8,)
    for list_size in list_sizes:
        sc.comment(f"L = {list_size}")
        job_id, _ = sc.decode(DEC_UCI, 501, 1024, list_size, 0, snr_db=4.0)
        sc.done()
        sc.emit("cycmax", job_id, 3500)
    sc.finish()


# ----------------------------------------------------------------------------
# Flow control and errors
# ----------------------------------------------------------------------------

def scenario_backpressure(sc):
    sc.start()
    sc.emit("bp", 40, 40, 40, 40, 40)
    sc.emit("cfg", "litebp", 40)
    sc.setup()
    tag = 4
    for _ in range(12):
        random_decode(sc)
    for _ in range(4):
        random_encode(sc)
    sc.comment("stream with gaps into a tag")
    length = 864 if sc.build == "handset" else 1000
    buffer = sc.arm(tag, length)
    job_type, a = (DEC_PBCH, 32) if sc.build == "handset" else (DEC_UCI, 100)
    _, llrs = sc.noisy_job(job_type, a, length)
    sc.decode(job_type, a, length, 8, 0, llrs=llrs, tag=tag, gen=1, in_addr=buffer)
    sc.stream(1, tag, llrs, gap=60)
    sc.emit("swait", 100000)
    sc.finish()


def scenario_ring_wrap(sc):
    sc.start()
    sc.setup(ring_sizes=(4, 2, 64, 64), cpl_size=4)
    for _ in range(11):
        random_decode(sc, ring=0, n_log2=6 if sc.build == "handset" else 5)
    for _ in range(5):
        random_decode(sc, ring=1)
    sc.rd(REG_CNT["MISS"], 0)
    sc.finish()


def scenario_priorities(sc):
    sc.start()
    sc.setup()
    for ring in (3, 2, 1, 0):
        for _ in range(4):
            random_decode(sc, ring=ring, kick=False)
    for ring in (3, 2, 1, 0):
        sc.emit("kick", ring)
    sc.finish()


def scenario_pool_full(sc):
    sc.start()
    sc.setup()
    for _ in range(40):
        ring = int(sc.rng.integers(0, 4))
        if sc.rng.random() < 0.2:
            random_encode(sc, ring=ring, kick=False)
        else:
            random_decode(sc, ring=ring, kick=False)
    for ring in range(4):
        sc.emit("kick", ring)
    sc.finish()


def scenario_cpl_full(sc):
    sc.start()
    sc.setup(cpl_size=4)
    sc.emit("cpause", 1)
    for _ in range(9):
        random_decode(sc, ring=int(sc.rng.integers(0, 4)))
    sc.poll(REG_CPL_PROD, 3, timeout=100000)
    sc.wait(5000)
    sc.rd(REG_CPL_PROD, 3)
    sc.rd(REG_STATUS, 0, 0x10)
    sc.emit("cpause", 0)
    sc.finish()


def scenario_desc_slverr(sc):
    sc.start()
    sc.setup()
    entry = sc.ring_addr[1]
    sc.emit("inject", 0, ID_DESC, 1, entry, entry + 64, SLVERR)
    job_id, _ = random_decode(sc, ring=1)
    sc.poll(REG_STATUS, 0x2, 0x2)
    sc.rd(REG_ERR_DESC, entry)
    sc.rd(REG_ERR_STATUS, ERR_DESC_FETCH, ERR_DESC_FETCH)
    sc.rd(ring_reg(1, RING_CONS), 0)
    sc.comment("other rings keep running while ring 1 is halted")
    random_decode(sc, ring=0)
    random_decode(sc, ring=2)
    sc.wait(4000)
    sc.rd(ring_reg(1, RING_CONS), 0)
    sc.comment("clearing the enable clears the halt, enabling retries the entry")
    sc.wr(REG_CTRL, sc.ctrl_value(rings=0xD))
    sc.poll(REG_STATUS, 0, 0x2)
    sc.wr(REG_CTRL, sc.ctrl_value())
    sc.emit("inject", 0, ID_DESC, 1, entry + 64, entry + 128, DECERR)
    random_decode(sc, ring=1)
    sc.poll(REG_STATUS, 0x2, 0x2)
    sc.rd(REG_ERR_DESC, entry + 64)
    sc.wr(REG_CTRL, sc.ctrl_value(rings=0xD))
    sc.wr(REG_CTRL, sc.ctrl_value())
    sc.finish(err_allow=ERR_DESC_FETCH)


def invalid_cases(sc):
    handset = sc.build == "handset"
    dec, other_dec = (DEC_DCI, DEC_UCI) if handset else (DEC_UCI, DEC_DCI)
    enc, other_enc = (ENC_UCI, ENC_DCI) if handset else (ENC_DCI, ENC_UCI)
    cases = [
        ("type not in the build (decode)", dict(job_type=other_dec, a=40, e=200)),
        ("type not in the build (encode)", dict(job_type=other_enc, a=40, e=200)),
        ("unused type 3", dict(job_type=3, a=40, e=200)),
        ("unused type 7", dict(job_type=7, a=40, e=200)),
        ("unused type 15", dict(job_type=15, a=40, e=200)),
        ("A below 12", dict(job_type=dec, a=11, e=200)),
        ("E above 8192", dict(job_type=dec, a=40, e=8193)),
        ("E below K", dict(job_type=dec, a=100, e=60)),
        ("LLR address not aligned", dict(job_type=dec, a=40, e=200, in_offset=4)),
        ("encode A below 12", dict(job_type=enc, a=11, e=200)),
        ("encode output not aligned", dict(job_type=enc, a=40, e=200, out_offset=8)),
    ]
    if sc.list_max < 16:
        # every list field is legal in the L=16 build
        cases[8:8] = [
            ("list size 0", dict(job_type=dec, a=40, e=200, list_size=0)),
            ("list size 9", dict(job_type=dec, a=40, e=200, list_size=9)),
        ]
    if handset:
        cases += [
            ("DCI A above 140", dict(job_type=DEC_DCI, a=141, e=400)),
            ("PBCH A not 32", dict(job_type=DEC_PBCH, a=31, e=864)),
            ("PBCH E not 864", dict(job_type=DEC_PBCH, a=32, e=863)),
            ("RNTI count 0", dict(job_type=DEC_DCI, a=40, e=200, rnti_count=0)),
            ("RNTI count 5", dict(job_type=DEC_DCI, a=40, e=200, rnti_count=5)),
        ]
    else:
        cases += [
            ("UCI A above 1706", dict(job_type=DEC_UCI, a=1707, e=4000)),
            ("PBCH encode E not 864", dict(job_type=ENC_PBCH, a=32, e=800)),
        ]
    return cases


def scenario_mem_errors(sc):
    sc.start()
    sc.setup()
    handset = sc.build == "handset"
    enc_type, enc_a, enc_e = (ENC_UCI, 40, 300) if handset else (ENC_DCI, 40, 300)
    sc.comment("encoder payload read and coded-bit write")
    sc.encode(enc_type, enc_a, enc_e, 0, status=ST_MEM_ERR,
              before_post=lambda words: sc.emit("inject", 0, ID_ENC, 1, words[4], words[4] + 16, SLVERR))
    sc.encode(enc_type, enc_a, enc_e, 0, status=ST_MEM_ERR,
              before_post=lambda words: sc.emit("inject", 1, ID_ENC, 1, words[6], words[6] + 16, SLVERR))
    sc.done()
    sc.rd(REG_ERR_STATUS, ERR_ENC_MEM, ERR_ENC_MEM)

    sc.comment("intake write error puts the tag in error")
    tag = 9
    job_type, a, e = (DEC_DCI, 40, 432) if handset else (DEC_UCI, 40, 432)
    rntis = (0x99,) if handset else ()
    buffer = sc.arm(tag, e)
    sc.emit("inject", 1, ID_INTAKE, 1, buffer, buffer + e, SLVERR)
    sc.decode(job_type, a, e, 4, 0, tag=tag, gen=1, in_addr=buffer, rntis=rntis, status=ST_LLR_TAG)
    _, llrs = sc.noisy_job(job_type, a, e, 4.0, rnti=0x99)
    sc.stream(1, tag, llrs)
    sc.generation[tag] = 0
    sc.emit("swait", 50000)
    sc.done()
    sc.rd(REG_ERR_STATUS, ERR_TAG_MEM, ERR_TAG_MEM)
    sc.rd(REG_ERR_TAG, tag, 0xF)
    sc.rd(tag_reg(tag, TAG_STATE), 0x500, 0x700)

    sc.comment("re-arming clears the error")
    sc.arm(tag, e, addr=buffer)
    sc.rd(tag_reg(tag, TAG_STATE), 0x100, 0x700)
    state = sc.generation.get(tag, 0)
    sc.stream(2, tag, llrs)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 0x100 | ((state + 1) & 0xFF), 0x7FF)
    sc.decode(job_type, a, e, 4, 0, llrs=llrs, tag=tag, gen=(state + 1) & 0xFF, in_addr=buffer, rntis=rntis)

    sc.comment("record write error drops the record")
    job_id, words = sc.decode(job_type, a, e, 4, 1, snr_db=4.0, rntis=rntis, flags=FLAG_NEVER, post=False)
    sc.emit("inject", 1, ID_RESULT, 1, words[5], words[5] + 32, SLVERR)
    sc.post(1, words)
    sc.poll(REG_ERR_STATUS, ERR_RESULT, ERR_RESULT)
    sc.rd(REG_ERR_RESULT, words[5])
    random_decode(sc)
    sc.finish(err_allow=ERR_ENC_MEM | ERR_TAG_MEM | ERR_RESULT)


def scenario_invalid(sc):
    sc.start()
    sc.setup()
    for name, case in invalid_cases(sc):
        job_type, a, e = case["job_type"], case["a"], case["e"]
        list_size = case.get("list_size", 4)
        rnti_count = case.get("rnti_count", 1)
        in_addr = sc.alloc(max(e, 16)) + case.get("in_offset", 0)
        result_addr = sc.alloc(64) + case.get("result_offset", 0)
        out_addr = sc.alloc(16 * ((e + 127) // 128) + 32) + case.get("out_offset", 0)
        if gwparams.fields_ok(job_type, a, e, list_size, rnti_count, sc.build, in_addr, result_addr, out_addr):
            raise RuntimeError(f"model accepts the invalid case '{name}'")
        sc.comment(name)
        job_id = sc.job_id()
        flags = FLAG_NORECORD if "result_offset" in case else 0
        sc.expect(job_id, ST_INVALID, flags)
        sc.post(int(sc.rng.integers(0, 4)),
                sc.descriptor(job_type, job_id, a, e, list_size, None, 0, 0, (0x4321,), FAR_DEADLINE, in_addr,
                              result_addr, out_addr, rnti_count=rnti_count))
    sc.comment("deadline 2^30 or more ahead")
    sc.decode(DEC_DCI if sc.build == "handset" else DEC_UCI, 40, 200, 4, 0, deadline=(1 << 30) + 4096,
              status=ST_INVALID)
    sc.comment("a valid job after the rejections")
    random_decode(sc)
    sc.done()
    sc.rd(REG_CNT["DONE"], 1)
    sc.comment("result address not aligned, record location unspecified")
    dec = DEC_DCI if sc.build == "handset" else DEC_UCI
    sc.decode(dec, 40, 200, 4, 0, status=ST_INVALID, flags=FLAG_NORECORD, result_addr=sc.alloc(64) + 8)
    sc.finish()


def scenario_deadline_admit(sc):
    sc.start(near_wrap=True)
    sc.setup()
    from gwmodel import decoder
    job_type, a, e = (DEC_DCI, 140, 864) if sc.build == "handset" else (DEC_UCI, 501, 1024)
    cycles = decoder.decode_cycles(job_type, a, e, sc.shortcuts, fork=sc.fork)
    n_log2 = gwparams.code_params(job_type, a, e)["n_log2"]
    slack = min(cycles - 50, 500)
    if slack < min_decode_cycles(n_log2) + ADMIT_LATENCY + 150:
        raise RuntimeError("decode too short for an admission-time rejection")
    sc.comment(f"reachable at pool entry, not at admission (D = {cycles})")
    for _ in range(3):
        sc.decode(job_type, a, e, 8, 0, deadline=slack, status=ST_DEADLINE)
    random_decode(sc, ring=1)
    sc.done()
    sc.rd(REG_CNT["DEADLINE"], 3)
    sc.finish()


def scenario_deadline_unreachable(sc):
    sc.start(near_wrap=True)
    sc.setup()
    job_type, a, e = (DEC_DCI, 40, 200) if sc.build == "handset" else (DEC_UCI, 40, 200)
    for offset in (-100, -1, 0, 5, 20):
        sc.decode(job_type, a, e, sc.list_size or 4, 0, deadline=offset & 0xFFFFFFFF, status=ST_DEADLINE)
    enc_type, enc_a, enc_e = (ENC_UCI, 40, 200) if sc.build == "handset" else (ENC_PBCH, 32, 864)
    sc.encode(enc_type, enc_a, enc_e, 1, deadline=5, status=ST_DEADLINE)
    random_decode(sc)
    random_encode(sc)
    sc.done()
    sc.rd(REG_CNT["DEADLINE"], 6)
    sc.finish()


# ----------------------------------------------------------------------------
# Reset in mid-traffic
# ----------------------------------------------------------------------------

def traffic(sc, tag, count):
    length = 864 if sc.build == "handset" else 1000
    buffer = sc.arm(tag, length)
    job_type, a = (DEC_PBCH, 32) if sc.build == "handset" else (DEC_UCI, 100)
    _, llrs = sc.noisy_job(job_type, a, length)
    gen = sc.generation.get(tag, 0) + 1
    sc.decode(job_type, a, length, sc.list_max, 0, llrs=llrs, tag=tag, gen=gen, in_addr=buffer)
    sc.stream(sc.next_job, tag, llrs, gap=30)
    for _ in range(count):
        random_decode(sc)
    random_encode(sc)


def scenario_reset(sc):
    sc.start()
    sc.emit("bp", 20, 20, 20, 20, 20)
    sc.setup()
    for event in (EV_AR, EV_R, EV_AW, EV_W, EV_B, EV_S):
        traffic(sc, 1, 4)
        sc.reset(event, int(sc.rng.integers(1, 12)), int(sc.rng.integers(1, 12)))
        sc.rd(REG_CTRL, 0)
        sc.rd(REG_STATUS, 0x10, 0x1F1F)
        sc.rd(tag_reg(1, TAG_STATE), 0)
        sc.rd(REG_ERR_STATUS, 0)
        sc.setup()
        traffic(sc, 1, 3)
        sc.done()
    sc.finish()


# ----------------------------------------------------------------------------
# Design review findings
# ----------------------------------------------------------------------------

def scenario_dr2(sc):
    sc.start()
    sc.setup()
    for _ in range(6):
        long_decode(sc, ring=1, kick=False)
        short_decode(sc, ring=1, list_size=sc.random_list(), kick=False)
    sc.emit("kick", 1)
    sc.finish()


def core_count(sc):
    return gwparams.BUILDS[sc.build]["cores"]


def busy_cores(sc, count=None):
    for _ in range(JOB_SLOTS * core_count(sc) if count is None else count):
        long_decode(sc, ring=2)


def scenario_dr3_combine(sc):
    sc.start()
    sc.setup()
    tag = 2
    buffer = sc.arm(tag, 864, accumulate=True)
    sc.emit("zero", buffer, 864)
    payload = sc.rng.integers(0, 2, 32)
    _, bits = sc.codeword(DEC_PBCH, 32, 864, payload=payload)
    first = sc.channel(bits, -2.0, 14.0)
    second = sc.channel(bits, -2.0, 14.0)
    combined = accumulate(first, second)

    sc.comment("SS block 1 lands, generation 1")
    sc.stream(1, tag, first)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 1, 0x2FF)
    sc.comment("long jobs hold every buffer half")
    busy_cores(sc)
    sc.wait(300)
    sc.comment("J1 waits on generation 1 while SS block 2 arrives")
    sc.decode(DEC_PBCH, 32, 864, 8, 0, llrs=first, tag=tag, gen=1, in_addr=buffer)
    sc.poll(ring_reg(0, RING_CONS), 1)
    sc.poll(tag_reg(tag, TAG_STATE), 0, 0x1F0000, equal=False)
    sc.stream(2, tag, second)
    sc.decode(DEC_PBCH, 32, 864, 8, 0, llrs=combined, tag=tag, gen=2, in_addr=buffer)
    sc.emit("swait", 200000)
    sc.emit("hold", 2, 1, 1000000)
    sc.finish()


def scenario_dr3_stale(sc):
    sc.start()
    sc.setup()
    tag = 3
    buffer = sc.arm(tag, 864, accumulate=True)
    sc.emit("zero", buffer, 864)
    payload = sc.rng.integers(0, 2, 32)
    _, bits = sc.codeword(DEC_PBCH, 32, 864, payload=payload)
    first = sc.channel(bits, 0.0, 14.0)
    second = sc.channel(bits, 0.0, 14.0)
    combined = accumulate(first, second)
    sc.stream(1, tag, first)
    sc.stream(2, tag, second)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 2, 0x2FF)
    sc.comment("generation 1 has passed")
    sc.decode(DEC_PBCH, 32, 864, 8, 0, tag=tag, gen=1, in_addr=buffer, status=ST_LLR_TAG)
    sc.decode(DEC_PBCH, 32, 864, 8, 0, tag=tag, gen=0, in_addr=buffer, status=ST_LLR_TAG)
    sc.decode(DEC_PBCH, 32, 864, 8, 1, llrs=combined, tag=tag, gen=2, in_addr=buffer)
    sc.comment("a generation far behind wraps to a negative distance")
    sc.decode(DEC_PBCH, 32, 864, 8, 1, tag=tag, gen=0x90, in_addr=buffer, status=ST_LLR_TAG)
    sc.done()
    sc.finish()


def scenario_dr3_rearm(sc):
    sc.start()
    sc.setup()
    tag = 3
    job_type, a, e = (DEC_DCI, 60, 432) if sc.build == "handset" else (DEC_UCI, 60, 432)
    rntis = (0x4242,) if job_type == DEC_DCI else ()
    old_buffer = sc.arm(tag, e)
    _, first = sc.noisy_job(job_type, a, e, 4.0, rnti=0x4242)
    sc.stream(1, tag, first)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 0x101, 0x3FF)
    busy_cores(sc)
    sc.wait(300)
    sc.decode(job_type, a, e, 4, 0, llrs=first, tag=tag, gen=1, in_addr=old_buffer, rntis=rntis)
    sc.poll(tag_reg(tag, TAG_STATE), 0, 0x1F0000, equal=False)
    sc.comment("arm refused while the tag has a reader")
    new_buffer = sc.alloc(8192)
    sc.wr(tag_reg(tag, TAG_ADDR), new_buffer)
    sc.wr(tag_reg(tag, TAG_CFG), 1 << 31)
    sc.wait(4)
    sc.rd(REG_ERR_STATUS, ERR_TAG_REARM, ERR_TAG_REARM)
    sc.rd(REG_ERR_TAG, tag, 0xF)
    sc.rd(tag_reg(tag, TAG_STATE), 0x101, 0x7FF)
    sc.done()
    sc.comment("arm accepted once the reader has finished")
    sc.wr(REG_ERR_STATUS, ERR_TAG_REARM)
    sc.arm(tag, e, addr=new_buffer)
    sc.wait(4)
    sc.rd(REG_ERR_STATUS, 0, ERR_TAG_REARM)
    _, second = sc.noisy_job(job_type, a, e, 4.0, rnti=0x4242)
    sc.stream(2, tag, second)
    sc.decode(job_type, a, e, 4, 0, llrs=second, tag=tag, gen=2, in_addr=new_buffer, rntis=rntis)
    sc.finish(err_allow=ERR_TAG_REARM)


def scenario_dr4(sc):
    sc.start()
    sc.setup()
    busy_cores(sc)
    sc.wait(800)
    job_type, a, e = (DEC_DCI, 60, 864) if sc.build == "handset" else (DEC_UCI, 60, 864)
    llr_addr = sc.alloc(e)
    rntis = (0x1111, 0x2222)
    _, llrs = sc.noisy_job(job_type, a, e, 4.0, rnti=0x2222)
    sc.mem(llr_addr, pack_bytes(llrs))
    sc.comment("three jobs on one key, error on the second recovery burst")
    sc.comment("the owner and its one sharer hold both job slots of the core while the half loads;")
    sc.comment("the third job is not bound to the half, so it recovers again and decodes")
    sc.emit("inject", 0, ID_REC, 2, llr_addr, llr_addr + e, SLVERR)
    sc.emit("lat", ID_REC, 3000, 3200)
    first_sizes, later_sizes = ((8, 4, 2), (8, 1)) if sc.list_max < 16 else ((16, 9, 2), (16, 1))
    for list_size, status in zip(first_sizes, (ST_LLR_FETCH, ST_LLR_FETCH, ST_OK)):
        sc.decode(job_type, a, e, list_size, 0, llrs=llrs, in_addr=llr_addr, rntis=rntis if job_type == DEC_DCI else (),
                  status=status)
    sc.done()
    sc.emit("lat", ID_REC, 2, 24)
    sc.rd(REG_ERR_STATUS, ERR_LLR_FETCH, ERR_LLR_FETCH)
    sc.comment("later jobs on the same key recover again")
    for list_size in later_sizes:
        sc.decode(job_type, a, e, list_size, 0, llrs=llrs, in_addr=llr_addr,
                  rntis=rntis if job_type == DEC_DCI else ())
    sc.finish(err_allow=ERR_LLR_FETCH)


def scenario_dr6_pool(sc):
    sc.start()
    sc.setup(ring_sizes=(64, 64, 64, 32))
    tag = 5
    job_type, a, e = (DEC_DCI, 40, 432) if sc.build == "handset" else (DEC_UCI, 40, 432)
    buffer = sc.arm(tag, e)
    bound = ADMIT_LATENCY + min_decode_cycles(gwparams.code_params(job_type, a, e)["n_log2"])
    waiting = []
    for _ in range(20):
        job_id, _ = sc.decode(job_type, a, e, 4, 3, tag=tag, gen=1, in_addr=buffer, deadline=40000,
                              status=ST_DEADLINE, flags=FLAG_EXPIRE, bound=bound, kick=False)
        waiting.append(job_id)
    sc.emit("kick", 3)
    sc.wait(2000)
    sc.rd(REG_POOL, 10, 0x1F)
    sc.comment("ring 0 enters through its reserved entries")
    first, _ = random_decode(sc, ring=0)
    second, _ = random_decode(sc, ring=1)
    sc.done(600000)
    sc.emit("order", first, waiting[0])
    sc.emit("order", second, waiting[0])
    sc.finish()


def scenario_dr6_expiry(sc):
    sc.start(near_wrap=True)
    sc.setup()
    tag = 6
    job_type, a, e = (DEC_DCI, 40, 432) if sc.build == "handset" else (DEC_UCI, 40, 432)
    buffer = sc.arm(tag, e)
    bound = ADMIT_LATENCY + min_decode_cycles(gwparams.code_params(job_type, a, e)["n_log2"])
    sc.decode(job_type, a, e, 4, 0, tag=tag, gen=1, in_addr=buffer, deadline=6000, status=ST_DEADLINE,
              flags=FLAG_EXPIRE, bound=bound)
    sc.decode(job_type, a, e, 4, 1, tag=tag, gen=3, in_addr=buffer, deadline=9000, status=ST_DEADLINE,
              flags=FLAG_EXPIRE, bound=bound)
    random_decode(sc, ring=2)
    sc.done()
    sc.rd(REG_POOL, 0, 0x1F)
    sc.finish()


def scenario_dr7(sc):
    sc.start()
    sc.setup()
    sc.emit("mark")
    first = sc.next_job
    for _ in range(40):
        n_log2 = int(sc.rng.integers(6, 9))
        a, e = uci_code(sc, n_log2, (20, 60))
        sc.decode(DEC_UCI, a, e, 8, int(sc.rng.integers(0, 4)), snr_db=4.0, kick=False)
    for ring in range(4):
        sc.emit("kick", ring)
    sc.done()
    sc.emit("util", first, sc.next_job - 1)
    sc.finish()


def scenario_dr8(sc):
    sc.start()
    sc.setup()
    sizes = (6,) if sc.build == "handset" else (5, 6)
    for n_log2 in sizes:
        for list_size in range(1, sc.list_max + 1):
            if sc.build == "handset":
                a, e = pick_code(sc, DEC_DCI, n_log2, (12, 28), (48, 128))
                sc.decode(DEC_DCI, a, e, list_size, int(sc.rng.integers(0, 4)), snr_db=4.0)
            else:
                a, e = uci_code(sc, n_log2, (12, 30))
                sc.decode(DEC_UCI, a, e, list_size, int(sc.rng.integers(0, 4)), snr_db=4.0)
    sc.finish()


def scenario_dr9(sc):
    sc.start(watchdog=4_000_000)
    sc.setup()
    coresets = 4
    sizes = (40, 70)
    pbch_tag = 8
    pbch_buffer = sc.arm(pbch_tag, 864, accumulate=True)
    sc.emit("zero", pbch_buffer, 864)
    pbch_payload = sc.rng.integers(0, 2, 32)
    _, pbch_bits = sc.codeword(DEC_PBCH, 32, 864, payload=pbch_payload)
    blocks = [sc.channel(pbch_bits, -3.0, 10.0) for _ in range(coresets)]

    sc.comment("PBCH jobs, one per SS block generation")
    running = np.zeros(864, dtype=np.int8)
    for gen, block in enumerate(blocks, start=1):
        running = accumulate(running, block)
        sc.decode(DEC_PBCH, 32, 864, 8, 0, llrs=running.copy(), tag=pbch_tag, gen=gen, in_addr=pbch_buffer)

    sc.comment("48 PDCCH candidates over four CORESETs")
    segments = []
    first_candidate = sc.next_job
    for coreset in range(coresets):
        buffer = sc.arm(coreset, 16 * CCE_LLRS)
        llrs = sc.channel(sc.rng.integers(0, 2, 16 * CCE_LLRS), -10.0, 4.0)
        for start, level, a in ((0, 8, sizes[0]), (8, 4, sizes[1])):
            rnti = 0x4000 + coreset
            _, bits = sc.codeword(DEC_DCI, a, level * CCE_LLRS, rnti=rnti)
            llrs[start * CCE_LLRS:(start + level) * CCE_LLRS] = sc.channel(bits, 3.0, 12.0)
        rntis = (0x4000 + coreset, 0xFFFF)
        for start, level in ((0, 8), (8, 8), (0, 4), (4, 4), (8, 4), (12, 4)):
            e = level * CCE_LLRS
            for a in sizes:
                offset = start * CCE_LLRS
                sc.decode(DEC_DCI, a, e, 8, 1 + coreset % 2, llrs=llrs[offset:offset + e], tag=coreset, gen=1,
                          in_addr=buffer + offset, rntis=rntis)
        segments.append(llrs)
    last_candidate = sc.next_job - 1

    sc.comment("CORESETs and SS blocks share the stream")
    for index in range(coresets):
        sc.stream(10 + index, index, segments[index], gap=5)
        sc.stream(20 + index, pbch_tag, blocks[index], gap=5)
    sc.emit("swait", 2000000)
    sc.done(2000000)
    sc.emit("latency", 10 + coresets - 1, first_candidate, last_candidate, 48000)
    sc.emit("concur", 1, 1)
    sc.finish()


def scenario_sr2(sc):
    sc.start()
    sc.setup()
    tag = 6
    length = 2048
    job_type, a, e = (DEC_DCI, 40, 432) if sc.build == "handset" else (DEC_UCI, 40, 432)
    rntis = (0x3333,) if job_type == DEC_DCI else ()
    buffer = sc.arm(tag, length)
    _, code = sc.noisy_job(job_type, a, e, 4.0, rnti=0x3333)
    first = sc.channel(sc.rng.integers(0, 2, length), 0.0, 8.0)
    second = first.copy()
    second[:e] = code
    sc.stream(1, tag, first)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 0x101, 0x3FF)
    sc.comment("a job naming generation 1 arrives while segment 2 overwrites it")
    sc.stream(2, tag, second, gap=85)
    sc.poll(tag_reg(tag, TAG_STATE), 0x200, 0x200)
    sc.decode(job_type, a, e, 4, 0, tag=tag, gen=1, in_addr=buffer, rntis=rntis, status=ST_LLR_TAG)
    sc.emit("swait", 100000)
    sc.decode(job_type, a, e, 4, 0, llrs=second[:e], tag=tag, gen=2, in_addr=buffer, rntis=rntis)
    sc.finish()


def scenario_sr3(sc):
    sc.start()
    sc.setup()
    tag = 7
    job_type, a, e = (DEC_DCI, 40, 432) if sc.build == "handset" else (DEC_UCI, 40, 432)
    rntis = (0x5555,) if job_type == DEC_DCI else ()
    buffer = sc.arm(tag, e)
    _, first = sc.noisy_job(job_type, a, e, 4.0, rnti=0x5555)
    _, second = sc.noisy_job(job_type, a, e, 4.0, rnti=0x5555)
    sc.comment("slow write responses on the intake")
    sc.emit("lat", ID_INTAKE, 400, 500)
    sc.decode(job_type, a, e, 4, 0, llrs=first, tag=tag, gen=1, in_addr=buffer, rntis=rntis)
    sc.poll(ring_reg(0, RING_CONS), 1)
    sc.stream(1, tag, first, gap=0)
    sc.stream(2, tag, second, gap=0)
    sc.decode(job_type, a, e, 4, 0, llrs=second, tag=tag, gen=2, in_addr=buffer, rntis=rntis)
    sc.emit("swait", 100000)
    sc.emit("hold", 2, 300, 1000000)
    sc.emit("lat", ID_INTAKE, 2, 24)
    sc.finish()


def scenario_sr4(sc):
    sc.start()
    sc.setup()
    for _ in range(2):
        long_decode(sc, ring=0)
    sc.done()
    sc.poll(REG_STATUS, 0x10, 0x10)
    sc.comment("the cycle count moves past 2^31 while the block is idle")
    sc.emit("jump", 0x8000_1000)
    sc.wait(100)
    for _ in range(2):
        long_decode(sc, ring=0)
    short_decode(sc, ring=1)
    sc.done()
    sc.poll(REG_STATUS, 0x10, 0x10)
    sc.emit("jump", 0x7FFF_F000)
    sc.wait(100)
    long_decode(sc, ring=0)
    random_encode(sc, ring=1)
    sc.finish()


def scenario_sr5(sc):
    sc.start()
    sc.setup()
    from gwmodel import decoder
    a, e = 400, 1200
    code = gwparams.code_params(DEC_UCI, a, e)
    if not code["segmented"]:
        raise RuntimeError("A=400, E=1200 is not segmented")
    cycles = decoder.decode_cycles(DEC_UCI, a, e, sc.shortcuts, fork=sc.fork)
    slack = ADMIT_LATENCY + min_decode_cycles(code["n_log2"]) + 400
    if slack >= cycles:
        raise RuntimeError("segment decode too short for the joint rejection case")
    sc.emit("mark")
    sc.comment(f"deadline {slack} cycles ahead, one segment alone needs D = {cycles}")
    sc.decode(DEC_UCI, a, e, 8, 0, deadline=slack, status=ST_DEADLINE)
    sc.done()
    sc.wait(200)
    sc.rd(REG_CNT["BUSY0"], 0)
    sc.rd(REG_CNT["BUSY1"], 0)
    sc.rd(REG_CNT["BUSY2"], 0)
    sc.rd(REG_CNT["DEADLINE"], 1)
    sc.comment("the same job with room to run")
    sc.decode(DEC_UCI, a, e, 8, 0, snr_db=4.0)
    sc.decode(DEC_UCI, 1013, 2100, 4, 1, snr_db=4.0)
    sc.finish()


# ----------------------------------------------------------------------------
# Generation hand-over at the intake
# ----------------------------------------------------------------------------

def tag_job(sc):
    if sc.build == "handset":
        return DEC_DCI, 40, 432, (0x6161,)
    return DEC_UCI, 40, 432, ()


def tag_segment(sc, job_type, a, e, rntis):
    _, llrs = sc.noisy_job(job_type, a, e, 4.0, rnti=rntis[0] if rntis else 0)
    return llrs


def after_segment(contents, segment, accumulate_mode):
    return accumulate(contents, segment) if accumulate_mode else segment.copy()


def handover_round(sc, tag, contents, accumulate_mode, busy, latency, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    buffer = sc.tag_addr[tag]
    gen = sc.generation.get(tag, 0)
    first = tag_segment(sc, job_type, a, e, rntis)
    second = tag_segment(sc, job_type, a, e, rntis)
    after_first = after_segment(contents, first, accumulate_mode)
    after_second = after_segment(after_first, second, accumulate_mode)
    mode = "accumulate" if accumulate_mode else "overwrite"
    sc.comment(f"{mode}, cores {'busy' if busy else 'idle'}, intake latency {latency[0]} to {latency[1]}")
    sc.emit("lat", ID_INTAKE, *latency)
    if busy:
        busy_cores(sc)
        sc.wait(300)
    sc.watch(0, ID_REC, buffer, buffer + e)
    job_id, _ = sc.decode(job_type, a, e, 4, 0, llrs=after_first, tag=tag, gen=(gen + 1) & 0xFF, in_addr=buffer,
                          rntis=rntis)
    sc.emit("entered", job_id, 20000)
    sc.comment("generation g+1 then g+2 back to back, no idle cycle between them")
    sc.stream(segment_id, tag, first, gap=0)
    sc.stream(segment_id + 1, tag, second, gap=0)
    sc.emit("swait", 400000)
    sc.done()
    sc.emit("after", segment_id + 1, 0)
    sc.decode(job_type, a, e, 2, 1, llrs=after_second, tag=tag, gen=(gen + 2) & 0xFF, in_addr=buffer, rntis=rntis)
    sc.done()
    sc.emit("lat", ID_INTAKE, 2, 24)
    return after_second


def rearm_round(sc, tag, accumulate_mode, delay, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    gen = sc.generation.get(tag, 0)
    buffer = sc.alloc(e + 64)
    contents = sc.channel(sc.rng.integers(0, 2, e), 0.0, 20.0)
    sc.mem(buffer, pack_bytes(contents))
    first = tag_segment(sc, job_type, a, e, rntis)
    second = tag_segment(sc, job_type, a, e, rntis)
    after_first = after_segment(contents, first, accumulate_mode)
    after_second = after_segment(after_first, second, accumulate_mode)
    mode = "accumulate" if accumulate_mode else "overwrite"
    sc.comment(f"re-arm to a new buffer in {mode} mode, stream gate opens {delay} cycles after the arm")
    sc.watch(0, ID_REC, buffer, buffer + e)
    job_id, _ = sc.decode(job_type, a, e, 4, 0, llrs=after_first, tag=tag, gen=(gen + 1) & 0xFF, in_addr=buffer,
                          rntis=rntis)
    sc.emit("entered", job_id, 20000)
    sc.gate(True)
    sc.stream(segment_id, tag, first, gap=0)
    sc.stream(segment_id + 1, tag, second, gap=0)
    sc.wr(tag_reg(tag, TAG_ADDR), buffer)
    sc.wr(tag_reg(tag, TAG_LEN), e)
    sc.wrgate(tag_reg(tag, TAG_CFG), (1 << 31) | int(accumulate_mode), delay)
    sc.tag_addr[tag] = buffer
    sc.emit("swait", 400000)
    sc.done()
    sc.emit("beat", segment_id)
    sc.comment("the arm must not have been refused")
    sc.rd(REG_ERR_STATUS, 0, ERR_TAG_REARM)
    sc.wr(REG_ERR_STATUS, ERR_TAG_REARM)
    sc.emit("after", segment_id + 1, 0)
    sc.decode(job_type, a, e, 2, 1, llrs=after_second, tag=tag, gen=(gen + 2) & 0xFF, in_addr=buffer, rntis=rntis)
    sc.done()
    return after_second


def scenario_intake_settle(sc):
    sc.start()
    sc.setup()
    job_type, a, e, rntis = tag_job(sc)
    segment_id = 1
    for tag, accumulate_mode in ((10, False), (12, True)):
        buffer = sc.arm(tag, e, accumulate=accumulate_mode)
        contents = np.zeros(e, dtype=np.int8)
        sc.emit("zero", buffer, e + 16)
        for busy in (False, True):
            for latency in ((2, 24), (1, 1), (6, 6), (30, 40)):
                contents = handover_round(sc, tag, contents, accumulate_mode, busy, latency, segment_id)
                segment_id += 2
    sc.comment("re-arm while a job waits on the next generation")
    tag = 13
    sc.arm(tag, e)
    for accumulate_mode in (True, False):
        for delay in (1, 2, 3):
            rearm_round(sc, tag, accumulate_mode, delay, segment_id)
            segment_id += 2
    sc.finish()


def first_arm_round(sc, tag, delay, segment_id):
    """First arm of a tag after reset while a job on generation 0 waits."""
    job_type, a, e, rntis = tag_job(sc)
    buffer = sc.alloc(e + 64)
    present = tag_segment(sc, job_type, a, e, rntis)
    following = tag_segment(sc, job_type, a, e, rntis)
    sc.mem(buffer, pack_bytes(present))
    sc.comment(f"first arm of tag {tag} with a job waiting on generation 0, segment {delay} cycles later")
    sc.wr(tag_reg(tag, TAG_ADDR), buffer)
    sc.wr(tag_reg(tag, TAG_LEN), e)
    sc.watch(0, ID_REC, buffer, buffer + e)
    job_id, _ = sc.decode(job_type, a, e, 4, 0, llrs=present, tag=tag, gen=0, in_addr=buffer, rntis=rntis,
                          flags=FLAG_ALT_TAG)
    sc.emit("entered", job_id, 20000)
    sc.wait(50)
    sc.gate(True)
    sc.stream(segment_id, tag, following, gap=0)
    sc.wrgate(tag_reg(tag, TAG_CFG), 1 << 31, delay)
    sc.emit("swait", 400000)
    sc.done()
    sc.emit("armrule", job_id, segment_id, 0)
    sc.wr(REG_ERR_STATUS, ERR_TAG_LEN | ERR_TAG_REARM)


def scenario_first_arm(sc):
    sc.start()
    sc.setup()
    segment_id = 1
    for delay in (1, 2, 3, 1, 2, 3):
        first_arm_round(sc, 9, delay, segment_id)
        segment_id += 1
        sc.reset(EV_NOW, 0, 3)
        sc.setup()
    sc.finish(err_allow=ERR_TAG_LEN | ERR_TAG_REARM)


def scenario_rearm_next_cycle(sc):
    sc.start()
    sc.setup()
    job_type, a, e, rntis = tag_job(sc)
    sc.comment("segment presented in the first cycle after the arm's register handshake")
    tag = 13
    sc.arm(tag, e)
    segment_id = 1
    for accumulate_mode in (True, False, True, False):
        rearm_round(sc, tag, accumulate_mode, 0, segment_id)
        segment_id += 2
    sc.finish()


# ----------------------------------------------------------------------------
# Half left by its last sharer while loading
# ----------------------------------------------------------------------------

def scenario_orphan_half(sc):
    sc.start()
    sc.setup()
    tag = 11
    if sc.build == "handset":
        job_type, a, e, rntis = DEC_DCI, 40, 2048, (0x7117,)
    else:
        job_type, a, e, rntis = DEC_UCI, 40, 2048, ()
    code = gwparams.code_params(job_type, a, e)
    if code["rm_mode"] != RM_REPEAT or e < 4 << code["n_log2"]:
        raise RuntimeError("the orphan case needs heavy repetition")
    bound = ADMIT_LATENCY + min_decode_cycles(code["n_log2"])
    buffer = sc.arm(tag, e)
    current = tag_segment(sc, job_type, a, e, rntis)
    segment_id = 1
    sc.stream(segment_id, tag, current, gap=0)
    segment_id += 1
    sc.emit("swait", 100000)
    sc.poll(tag_reg(tag, TAG_STATE), 0x100 | sc.generation[tag], 0x7FF)

    sc.comment("slow recovery reads keep every half loading for over 1,500 cycles")
    sc.emit("lat", ID_REC, 1500, 1600)
    sc.emit("lat", ID_DESC, 2, 2)
    # the outcome changes within a few cycles around -12, so that range is swept in steps of two
    rounds = [(offset, False) for offset in (-300, 100, 600)]
    rounds += [(offset, False) for offset in range(-22, 2, 2)]
    rounds += [(-100, True), (-14, True)]
    for offset, slots_full in rounds:
        gen = sc.generation[tag]
        following = tag_segment(sc, job_type, a, e, rntis)
        sc.comment(f"B arrives {offset} cycles after A's deadline becomes unreachable"
                   + (", every other job slot taken" if slots_full else ""))
        owner, _ = sc.decode(job_type, a, e, 8, 0, llrs=current, tag=tag, gen=gen, in_addr=buffer, rntis=rntis,
                             deadline=800, status=ST_DEADLINE, flags=FLAG_EXPIRE, bound=bound)
        sc.poll(tag_reg(tag, TAG_STATE), 0, 0x1F0000, equal=False, timeout=20000)
        if slots_full:
            for _ in range(JOB_SLOTS * core_count(sc) - 1):
                short_decode(sc, ring=2, snr_db=4.0)
        sc.stream(segment_id, tag, following, gap=0)
        sc.emit("at", owner, (offset - bound) & 0xFFFFFFFF)
        joiner, _ = sc.decode(job_type, a, e, 4, 1, llrs=current, tag=tag, gen=gen, in_addr=buffer, rntis=rntis,
                              flags=FLAG_ALT_TAG, kick=False)
        sc.emit("watchdesc", 1, joiner)
        sc.emit("kick", 1)
        sc.emit("entered", joiner, 20000)
        sc.emit("swait", 400000)
        sc.done()
        sc.emit("tagrule", joiner, segment_id, 1)
        segment_id += 1
        current = following
    sc.emit("lat", ID_REC, 2, 24)
    sc.emit("lat", ID_DESC, 2, 24)
    sc.comment("the last generation still decodes")
    sc.decode(job_type, a, e, 8, 2, llrs=current, tag=tag, gen=sc.generation[tag], in_addr=buffer, rntis=rntis)
    sc.finish()


# ----------------------------------------------------------------------------
# Cover points of the verification plan
# ----------------------------------------------------------------------------

def mode_cases(job_type, build):
    """(A, E, mode) around the puncture/shorten edge and the E = N edge."""
    cases = []
    for a in (30, 60, 100):
        k = gwparams.code_params(job_type, a, 400)["k"]
        edge = -(-16 * k // 7)
        for e, mode in ((edge - 1, RM_SHORTEN), (edge, RM_PUNCT), (edge + 1, RM_PUNCT)):
            cases.append((a, e, mode))
    for n_size in (128, 256):
        for e, mode in ((n_size - 1, None), (n_size, RM_REPEAT), (n_size + 1, RM_REPEAT)):
            cases.append((40, e, mode))
    cases.append((40, 2000, RM_REPEAT))
    checked = []
    for a, e, mode in cases:
        if not gwparams.fields_ok(job_type, a, e, 1, 1, build):
            continue
        code = gwparams.code_params(job_type, a, e)
        if code["rm_mode"] == RM_REPEAT and mode != RM_REPEAT:
            continue
        if mode is None:
            mode = code["rm_mode"]
        if code["rm_mode"] != mode:
            raise RuntimeError(f"type {job_type} A={a} E={e} has mode {code['rm_mode']}, wanted {mode}")
        checked.append((a, e, mode))
    if {mode for _, _, mode in checked} != {RM_REPEAT, RM_PUNCT, RM_SHORTEN}:
        raise RuntimeError(f"type {job_type} misses a rate-matching mode")
    return [(a, e) for a, e, _ in checked]


def scenario_cover_rate_match(sc):
    sc.start()
    sc.setup()
    handset = sc.build == "handset"
    dec_type = DEC_DCI if handset else DEC_UCI
    enc_type = ENC_UCI if handset else ENC_DCI
    rntis = (0x2B2B,) if handset else ()
    sc.comment("decodes one below and above the puncture/shorten edge and the E = N edge")
    for a, e in mode_cases(dec_type, sc.build):
        sc.decode(dec_type, a, e, 8, int(sc.rng.integers(0, 4)), snr_db=4.0, rntis=rntis)
    sc.comment("encodes at the same edges")
    for a, e in mode_cases(enc_type, sc.build):
        sc.encode(enc_type, a, e, int(sc.rng.integers(0, 4)), rnti=0x2B2B if enc_type == ENC_DCI else 0)
    if handset:
        code = gwparams.code_params(ENC_UCI, 12, 30)
        if code["n_log2"] != 5:
            raise RuntimeError("A=12, E=30 is not an N=32 code")
        sc.comment("UCI encode at N = 32")
        sc.encode(ENC_UCI, 12, 30, 0)
        sc.encode(ENC_UCI, 14, 27, 1)
    else:
        sc.comment("PBCH encode, repetition with E above N")
        sc.encode(ENC_PBCH, 32, 864, 0)
    sc.finish()


def noise_llrs(sc, e, amplitude=20.0):
    return np.clip(np.round(sc.rng.standard_normal(e) * amplitude), -128, 127).astype(np.int8)


def expect_model(sc, job_type, llrs, a, e, list_size, rntis, status, rnti_idx=None):
    from gwmodel import decoder
    result = decoder.decode(job_type, llrs, a, e, list_size, list(rntis), shortcuts=sc.shortcuts, fork=sc.fork)
    if int(result["status"]) != status:
        return False
    if rnti_idx is not None and int(result["rnti_idx"]) != rnti_idx:
        return False
    return True


def scenario_cover_crc_rnti(sc):
    sc.start()
    sc.setup()
    if sc.build == "handset":
        sc.comment("each of four RNTI entries matching")
        rntis = (0x1A01, 0x2B02, 0x3C03, 0x4D04)
        for list_size in (1, 8):
            for index in range(4):
                for _ in range(50):
                    _, llrs = sc.noisy_job(DEC_DCI, 60, 400, 6.0, rnti=rntis[index])
                    if expect_model(sc, DEC_DCI, llrs, 60, 400, list_size, rntis, ST_OK, index):
                        break
                else:
                    raise RuntimeError("no codeword decodes to RNTI entry {index}")
                sc.decode(DEC_DCI, 60, 400, list_size, index, llrs=llrs, rntis=rntis)
        sc.comment("every path fails CRC: RNTI not in the list, and pure noise")
        for list_size in (1, 4, 8):
            _, llrs = sc.noisy_job(DEC_DCI, 60, 400, 6.0, rnti=0x7777)
            if not expect_model(sc, DEC_DCI, llrs, 60, 400, list_size, rntis, ST_CRC_FAIL):
                raise RuntimeError("a foreign RNTI passes CRC in the model")
            sc.decode(DEC_DCI, 60, 400, list_size, 0, llrs=llrs, rntis=rntis)
        for job_type, a, e in ((DEC_DCI, 40, 200), (DEC_PBCH, 32, 864)):
            for list_size in (2, 8):
                llrs = noise_llrs(sc, e)
                rnti_list = rntis if job_type == DEC_DCI else ()
                if not expect_model(sc, job_type, llrs, a, e, list_size, rnti_list, ST_CRC_FAIL):
                    raise RuntimeError("noise passes CRC in the model")
                sc.decode(job_type, a, e, list_size, 1, llrs=llrs, rntis=rnti_list)
    else:
        sc.comment("every path fails CRC: pure noise on CRC-11, CRC-6 and a segmented code")
        for a, e in ((100, 400), (40, 1000), (15, 120), (500, 2000)):
            for list_size in (1, 8) if sc.list_max < 16 else (1, 8, 13, 16):
                for _ in range(50):
                    llrs = noise_llrs(sc, e)
                    if expect_model(sc, DEC_UCI, llrs, a, e, list_size, (), ST_CRC_FAIL):
                        break
                else:
                    raise RuntimeError("noise keeps passing CRC in the model")
                sc.decode(DEC_UCI, a, e, list_size, 2, llrs=llrs)
    sc.finish()


def scenario_cover_mem_errors(sc):
    sc.start()
    sc.setup()
    handset = sc.build == "handset"
    job_type, a, e = (DEC_DCI, 40, 432) if handset else (DEC_UCI, 40, 432)
    rntis = (0x5151,) if handset else ()

    sc.comment("descriptor fetch: DECERR halts ring 2, a retry after re-enabling decodes")
    entry = sc.ring_addr[2]
    sc.emit("inject", 0, ID_DESC, 1, entry, entry + 64, DECERR)
    sc.decode(job_type, a, e, 4, 2, snr_db=4.0, rntis=rntis)
    sc.poll(REG_STATUS, 0x4, 0x4)
    sc.rd(REG_ERR_DESC, entry)
    sc.wr(REG_CTRL, sc.ctrl_value(rings=0xB))
    sc.poll(REG_STATUS, 0, 0x4)
    sc.wr(REG_CTRL, sc.ctrl_value())
    sc.done()

    sc.comment("LLR fetch by rate recovery")
    job_id, words = sc.decode(job_type, a, e, 4, 0, rntis=rntis, status=ST_LLR_FETCH, post=False)
    sc.emit("inject", 0, ID_REC, 1, words[4], words[4] + e, SLVERR)
    sc.post(0, words)
    sc.done()
    sc.rd(REG_ERR_STATUS, ERR_LLR_FETCH, ERR_LLR_FETCH)
    sc.decode(job_type, a, e, 4, 0, snr_db=4.0, rntis=rntis)

    sc.comment("intake read in accumulate mode puts the tag in error")
    tag = 14
    buffer = sc.arm(tag, e, accumulate=True)
    sc.emit("zero", buffer, e + 16)
    sc.emit("inject", 0, ID_INTAKE, 1, buffer, buffer + e, SLVERR)
    sc.decode(job_type, a, e, 4, 1, tag=tag, gen=1, in_addr=buffer, rntis=rntis, status=ST_LLR_TAG)
    _, llrs = sc.noisy_job(job_type, a, e, 4.0, rnti=rntis[0] if rntis else 0)
    sc.stream(1, tag, llrs, gap=0)
    sc.generation[tag] = 0
    sc.emit("swait", 50000)
    sc.done()
    sc.rd(REG_ERR_STATUS, ERR_TAG_MEM, ERR_TAG_MEM)
    sc.rd(REG_ERR_TAG, tag, 0xF)
    sc.poll(tag_reg(tag, TAG_STATE), 0x500, 0x700)
    sc.comment("re-arming clears the error, the next segment lands")
    sc.emit("zero", buffer, e + 16)
    sc.arm(tag, e, accumulate=True, addr=buffer)
    sc.stream(2, tag, llrs, gap=0)
    sc.emit("swait", 50000)
    sc.poll(tag_reg(tag, TAG_STATE), 0x101, 0x7FF)
    sc.decode(job_type, a, e, 4, 1, llrs=llrs, tag=tag, gen=1, in_addr=buffer, rntis=rntis)

    sc.comment("intake write")
    tag = 15
    buffer = sc.arm(tag, e)
    sc.emit("inject", 1, ID_INTAKE, 1, buffer, buffer + e, SLVERR)
    sc.decode(job_type, a, e, 4, 1, tag=tag, gen=1, in_addr=buffer, rntis=rntis, status=ST_LLR_TAG)
    sc.stream(3, tag, llrs, gap=0)
    sc.emit("swait", 50000)
    sc.done()

    sc.comment("encoder payload fetch and coded-bit write")
    enc_type, enc_a, enc_e = (ENC_UCI, 40, 300) if handset else (ENC_DCI, 40, 300)
    sc.encode(enc_type, enc_a, enc_e, 3, status=ST_MEM_ERR,
              before_post=lambda words: sc.emit("inject", 0, ID_ENC, 1, words[4], words[4] + 16, SLVERR))
    sc.encode(enc_type, enc_a, enc_e, 3, status=ST_MEM_ERR,
              before_post=lambda words: sc.emit("inject", 1, ID_ENC, 1, words[6], words[6] + 16, SLVERR))
    sc.done()

    sc.comment("result writer: payload beat after the record")
    job_id, words = sc.decode(job_type, a, e, 4, 1, snr_db=4.0, rntis=rntis, flags=FLAG_NEVER, post=False)
    sc.emit("inject", 1, ID_RESULT, 1, words[5] + 32, words[5] + 48, SLVERR)
    sc.post(1, words)
    sc.poll(REG_ERR_STATUS, ERR_RESULT, ERR_RESULT)
    sc.rd(REG_ERR_RESULT, words[5])
    sc.wr(REG_ERR_STATUS, ERR_RESULT)

    sc.comment("result writer: the completion entry itself, PROD still advances")
    sc.done()
    sc.wait(200)
    sc.emit("cplfail")
    sc.decode(job_type, a, e, 4, 0, snr_db=4.0, rntis=rntis, flags=FLAG_NEVER)
    sc.poll(REG_ERR_STATUS, ERR_RESULT, ERR_RESULT)
    sc.wait(200)
    sc.emit("cplerr")
    sc.comment("traffic after the errors")
    for _ in range(3):
        random_decode(sc)
    random_encode(sc)
    sc.finish(err_allow=ERR_DESC_FETCH | ERR_LLR_FETCH | ERR_TAG_MEM | ERR_ENC_MEM | ERR_RESULT)


def scenario_cover_reset(sc):
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup()
    for event in (EV_R_INNER, EV_W_INNER, EV_S_INNER):
        traffic(sc, 1, 4)
        sc.reset(event, int(sc.rng.integers(1, 20)), int(sc.rng.integers(1, 6)))
        sc.rd(REG_CTRL, 0)
        sc.rd(REG_STATUS, 0x10, 0x1F1F)
        sc.rd(tag_reg(1, TAG_STATE), 0)
        sc.rd(REG_ERR_STATUS, 0)
        sc.setup()
        traffic(sc, 1, 3)
        sc.done()
    sc.finish()


def scenario_cover_pool(sc):
    sc.start()
    sc.setup()
    job_type, a, e, rntis = tag_job(sc)
    tag = 4
    buffer = sc.arm(tag, e)
    llrs = tag_segment(sc, job_type, a, e, rntis)
    sc.comment("ring 0 takes its two entries and the eight shared ones, rings 1 to 3 their two each")
    for ring, count in ((0, 10), (1, 2), (2, 2), (3, 2)):
        for _ in range(count):
            sc.decode(job_type, a, e, sc.random_list(), ring, llrs=llrs, tag=tag, gen=1, in_addr=buffer,
                      rntis=rntis)
    sc.poll(REG_POOL, 16, 0x1F)
    sc.rd(REG_STATUS, 16 << 8, 0x1F00)
    sc.comment("a third job of ring 1 stays in its ring while the pool is full")
    sc.decode(job_type, a, e, 8, 1, llrs=llrs, tag=tag, gen=1, in_addr=buffer, rntis=rntis)
    sc.wait(3000)
    sc.rd(REG_POOL, 16, 0x1F)
    sc.rd(ring_reg(1, RING_CONS), 2)
    sc.stream(1, tag, llrs)
    sc.emit("swait", 100000)
    sc.done()
    sc.rd(REG_POOL, 0, 0x1F)
    sc.finish()


# ----------------------------------------------------------------------------
# Unit boundary handshakes
# ----------------------------------------------------------------------------

def expect_counters(sc):
    done = sum(status in (ST_OK, ST_CRC_FAIL) for status in sc.statuses)
    sc.rd(REG_CNT["DONE"], done)
    sc.rd(REG_CNT["CRC_FAIL"], sum(status == ST_CRC_FAIL for status in sc.statuses))
    sc.rd(REG_CNT["REJECT"], len(sc.statuses) - done)
    sc.rd(REG_CNT["DEADLINE"], sum(status == ST_DEADLINE for status in sc.statuses))


def combining_job(sc):
    if sc.build == "handset":
        return DEC_PBCH, 32, 864, ()
    return DEC_UCI, 60, 864, ()


def scenario_arbiter_all(sc):
    sc.start(watchdog=4_000_000)
    sc.track_ids = True
    sc.emit("bp", 25, 15, 25, 15, 15)
    sc.emit("lat", 0xFFFFFFFF, 40, 120)
    sc.comment("the rarest requesters wait longest, so their bursts overlap the others")
    sc.emit("lat", ID_DESC, 200, 300)
    sc.emit("lat", ID_ENC, 200, 300)
    sc.setup()

    sc.comment("long accumulate segments without readers keep the intake reading")
    fill_tag, fill_len = 9, 8192
    fill_buffer = sc.arm(fill_tag, fill_len, accumulate=True)
    sc.emit("zero", fill_buffer, fill_len)
    fill = np.zeros(fill_len, dtype=np.int8)
    fills = [sc.channel(sc.rng.integers(0, 2, fill_len), 0.0, 40.0) for _ in range(8)]

    sc.comment("combining tag with one job per generation")
    comb_tag = 8
    job_type, a, e, rntis = combining_job(sc)
    comb_buffer = sc.arm(comb_tag, e, accumulate=True)
    sc.emit("zero", comb_buffer, e)
    _, bits = sc.codeword(job_type, a, e)
    blocks = [sc.channel(bits, -2.0, 12.0) for _ in range(4)]
    running = np.zeros(e, dtype=np.int8)
    for gen, block in enumerate(blocks, start=1):
        running = accumulate(running, block)
        sc.decode(job_type, a, e, 8, 0, llrs=running.copy(), tag=comb_tag, gen=gen, in_addr=comb_buffer,
                  rntis=rntis)

    for index, segment in enumerate(fills):
        sc.stream(1 + 2 * index, fill_tag, segment, gap=0)
        fill = accumulate(fill, segment)
        if index % 2:
            sc.stream(2 + 2 * index, comb_tag, blocks[index // 2], gap=0)

    sc.comment("decodes and encodes on every ring, fetched while the others run")
    for _ in range(40):
        random_decode(sc, kick=False)
    for _ in range(16):
        random_encode(sc, kick=False)
    for ring in range(4):
        sc.emit("kick", ring)

    sc.emit("swait", 1000000)
    sc.done(1000000)
    sc.emit("quiet", 20000)
    sc.comment("accumulated buffer of the long segments")
    sc.emit("memchk", fill_buffer, fill_len // 4, *pack_bytes(fill))
    sc.emit("concur", 0, 100)
    expect_counters(sc)
    sc.finish()


def mixed_round(sc, tag):
    random_decode(sc, ring=0)
    random_encode(sc, ring=1)
    sc.decode(7, 40, 200, 4, 2, status=ST_INVALID)
    random_decode(sc, ring=3)
    sc.decode(DEC_DCI if sc.build == "handset" else DEC_UCI, 40, 200, 4, 1, deadline=5, status=ST_DEADLINE)
    job_type, a, e, rntis = tag_job(sc)
    sc.decode(job_type, a, e, 4, 2, tag=tag, gen=0x80, in_addr=sc.tag_addr[tag], rntis=rntis, status=ST_LLR_TAG)
    if sc.build == "smallcell":
        sc.decode(DEC_UCI, 400, 1200, 4, 0, snr_db=4.0)
    random_encode(sc, ring=3)
    random_decode(sc, ring=2)


def scenario_cpl_full_mixed(sc):
    sc.start()
    sc.track_ids = True
    sc.emit("bp", 0, 10, 0, 0, 40)
    size = 4
    sc.setup(cpl_size=size)
    tag = 3
    sc.arm(tag, 432)
    for round_index in range(3):
        written = len(sc.statuses)
        sc.comment(f"round {round_index}: consumer stopped, every kind of result queued behind a full ring")
        sc.emit("cpause", 1)
        mixed_round(sc, tag)
        full = (written + size - 1) % size
        sc.poll(REG_CPL_PROD, full, timeout=100000)
        sc.wait(4000)
        sc.rd(REG_CPL_PROD, full)
        sc.rd(REG_STATUS, 0, 0x10)
        sc.emit("cpause", 0)
        sc.done()
    sc.emit("quiet", 20000)
    expect_counters(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Registered stream ready
# ----------------------------------------------------------------------------

def stream_setup(sc):
    sc.start()
    sc.setup()
    sc.emit("cfg", "streamrule", 1)


def expect_buffer(sc, addr, llrs):
    sc.emit("memchk", addr, (len(llrs) + 3) // 4, *pack_bytes(llrs))


def settle_tag(sc, tag):
    """Wait until the tag's last segment has every response and its generation shows."""
    sc.poll(tag_reg(tag, TAG_STATE), 0x100 | (sc.generation.get(tag, 0) & 0xFF), 0x3FF, timeout=20000)
    sc.wait(8)


def two_tags_round(sc, open_tag, open_len, held_tag, accumulate_mode, contents, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    held_buffer = sc.tag_addr[held_tag]
    open_buffer = sc.tag_addr[open_tag]
    gen = sc.generation[held_tag]
    following = tag_segment(sc, job_type, a, e, rntis)
    quiet = sc.channel(sc.rng.integers(0, 2, open_len), 0.0, 30.0)
    after = after_segment(contents, following, accumulate_mode)
    mode = "accumulate" if accumulate_mode else "overwrite"
    sc.comment(f"{open_len} LLRs on tag {open_tag}, then at once tag {held_tag} ({mode}) under a reader")
    sc.emit("lat", ID_REC, 1500, 1600)
    sc.watch(0, ID_REC, held_buffer, held_buffer + e)
    sc.decode(job_type, a, e, 4, 0, llrs=contents, tag=held_tag, gen=gen, in_addr=held_buffer, rntis=rntis)
    sc.poll(tag_reg(held_tag, TAG_STATE), 0, 0x1F0000, equal=False, timeout=20000)
    sc.stream(segment_id, open_tag, quiet, gap=0)
    sc.stream(segment_id + 1, held_tag, following, gap=0)
    sc.emit("swait", 400000)
    sc.done()
    sc.emit("lat", ID_REC, 2, 24)
    settle_tag(sc, open_tag)
    settle_tag(sc, held_tag)
    sc.emit("beat", segment_id)
    sc.emit("beat", segment_id + 1)
    sc.comment("an idle open tag costs exactly one cycle, the tag under a reader waits for its last read")
    sc.emit("hold", segment_id, 1, 1)
    sc.emit("after", segment_id + 1, 0)
    expect_buffer(sc, open_buffer, quiet)
    expect_buffer(sc, held_buffer, after)
    sc.decode(job_type, a, e, 2, 1, llrs=after, tag=held_tag, gen=(gen + 1) & 0xFF, in_addr=held_buffer,
              rntis=rntis)
    sc.done()
    return after


def scenario_stream_two_tags(sc):
    stream_setup(sc)
    job_type, a, e, rntis = tag_job(sc)
    segment_id = 1
    sc.comment("two open tags back to back, the second first beat in the cycle after the first TLAST")
    for first_len, second_len in ((8, 432), (432, 8), (1000, 64)):
        first = sc.channel(sc.rng.integers(0, 2, first_len), 0.0, 30.0)
        second = sc.channel(sc.rng.integers(0, 2, second_len), 0.0, 30.0)
        first_buffer = sc.arm(2, first_len)
        second_buffer = sc.arm(4, second_len)
        sc.wait(20)
        sc.stream(segment_id, 2, first, gap=0)
        sc.stream(segment_id + 1, 4, second, gap=0)
        sc.emit("swait", 50000)
        settle_tag(sc, 2)
        settle_tag(sc, 4)
        sc.emit("beat", segment_id)
        sc.emit("beat", segment_id + 1)
        sc.emit("hold", segment_id, 1, 1)
        sc.emit("hold", segment_id + 1, 1, 1000)
        expect_buffer(sc, first_buffer, first)
        expect_buffer(sc, second_buffer, second)
        segment_id += 2
    for held_tag, open_tag, accumulate_mode in ((3, 1, False), (12, 5, True)):
        buffer = sc.arm(held_tag, e, accumulate=accumulate_mode)
        sc.emit("zero", buffer, e + 16)
        contents = tag_segment(sc, job_type, a, e, rntis)
        sc.stream(segment_id, held_tag, contents, gap=0)
        sc.emit("swait", 50000)
        settle_tag(sc, held_tag)
        segment_id += 1
        if accumulate_mode:
            contents = accumulate(np.zeros(e, dtype=np.int8), contents)
        for open_len in (8, 64, 1000):
            sc.arm(open_tag, open_len)
            contents = two_tags_round(sc, open_tag, open_len, held_tag, accumulate_mode, contents, segment_id)
            segment_id += 2
    sc.emit("firstbeats", 0)
    sc.finish()


def arm_next_round(sc, tag, accumulate_mode, delay, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    gen = sc.generation.get(tag, 0)
    old_buffer = sc.tag_addr.get(tag)
    previous = sc.contents.get(tag)
    buffer = sc.alloc(e + 64)
    contents = sc.channel(sc.rng.integers(0, 2, e), 0.0, 20.0)
    sc.mem(buffer, pack_bytes(contents))
    following = tag_segment(sc, job_type, a, e, rntis)
    after = after_segment(contents, following, accumulate_mode)
    mode = "accumulate" if accumulate_mode else "overwrite"
    what = "first arm" if old_buffer is None else "re-arm"
    sc.comment(f"{what} of tag {tag} to a new buffer in {mode} mode, first beat {delay + 1} cycles after the arm")
    if old_buffer is not None:
        settle_tag(sc, tag)
    sc.gate(True)
    sc.stream(segment_id, tag, following, gap=0)
    sc.wr(tag_reg(tag, TAG_ADDR), buffer)
    sc.wr(tag_reg(tag, TAG_LEN), e)
    sc.wrgate(tag_reg(tag, TAG_CFG), (1 << 31) | int(accumulate_mode), delay)
    sc.tag_addr[tag] = buffer
    sc.emit("swait", 100000)
    sc.emit("beat", segment_id)
    sc.comment("a beat that meets a waiting arm is decided again after the arm is applied")
    sc.emit("hold", segment_id, 2 if delay == 0 else 1, 100000)
    sc.comment("the arm is taken and the segment lands in the new buffer")
    sc.rd(REG_ERR_STATUS, 0, ERR_TAG_REARM | ERR_TAG_LEN)
    sc.poll(tag_reg(tag, TAG_STATE), 0x100 | ((gen + 1) & 0xFF), 0x7FF, timeout=20000)
    expect_buffer(sc, buffer, after)
    if old_buffer is not None and previous is not None:
        sc.comment("the old buffer keeps the previous segment")
        expect_buffer(sc, old_buffer, previous)
    sc.decode(job_type, a, e, 4, 0, llrs=after, tag=tag, gen=(gen + 1) & 0xFF, in_addr=buffer, rntis=rntis)
    sc.done()
    sc.contents[tag] = after


def arm_race_round(sc, tag, delay, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    buffer = sc.alloc(e + 64)
    following = tag_segment(sc, job_type, a, e, rntis)
    sc.comment(f"gate opens {delay} cycles after the TAG_LEN write, then the arm of tag {tag} to a new buffer")
    settle_tag(sc, tag)
    sc.gate(True)
    sc.stream(segment_id, tag, following, gap=0)
    sc.wr(tag_reg(tag, TAG_ADDR), buffer)
    sc.wrgate(tag_reg(tag, TAG_LEN), e, delay)
    sc.emit("wrmark", tag_reg(tag, TAG_CFG), 1 << 31, 0xF, OKAY)
    sc.emit("swait", 100000)
    settle_tag(sc, tag)
    sc.emit("armrace", segment_id)
    sc.wr(REG_ERR_STATUS, ERR_TAG_REARM)
    sc.comment("a refused arm leaves the tag armed as before, so it is armed again to a known buffer")
    sc.arm(tag, e, addr=buffer)
    sc.wait(4)
    sc.rd(REG_ERR_STATUS, 0, ERR_TAG_REARM)
    sc.contents[tag] = None


def scenario_stream_arm_next_cycle(sc):
    stream_setup(sc)
    sc.contents = {}
    segment_id = 1
    tag = 6
    for accumulate_mode, delay in ((False, 0), (True, 0), (False, 1), (True, 0), (False, 0)):
        arm_next_round(sc, tag, accumulate_mode, delay, segment_id)
        segment_id += 1
    sc.comment("first beat offered around the arm's handshake, one cycle apart")
    for delay in range(0, 14):
        arm_race_round(sc, tag, delay, segment_id)
        segment_id += 1

    # The register driver draws the AW and W order of every write, so the same
    # gate delay lands a cycle apart from round to round, and one pass of the
    # window misses the handshake cycle with a chance of about two in nine.
    # The window is repeated eight times to make a miss negligible at any seed.
    sc.comment("gate delays 0 to 6 around the arm's handshake, eight passes")
    for delay in list(range(0, 7)) * 8:
        arm_race_round(sc, tag, delay, segment_id)
        segment_id += 1
    sc.emit("armsummary")
    sc.comment("first arm after reset")
    for accumulate_mode in (False, True):
        sc.reset(EV_NOW, 0, 3)
        sc.tag_addr = {}
        sc.contents = {}
        sc.setup()
        sc.emit("cfg", "streamrule", 1)
        arm_next_round(sc, tag, accumulate_mode, 0, segment_id)
        segment_id += 1
    sc.emit("firstbeats", 0)
    sc.finish(err_allow=ERR_TAG_REARM)


def reader_race_round(sc, tag, contents, delay, segment_id):
    job_type, a, e, rntis = tag_job(sc)
    buffer = sc.tag_addr[tag]
    gen = sc.generation[tag]
    following = tag_segment(sc, job_type, a, e, rntis)
    sc.comment(f"first beat offered {delay + 1} cycles after the RING_PROD write of a reader of generation {gen}")
    settle_tag(sc, tag)
    sc.gate(True)
    sc.stream(segment_id, tag, following, gap=0)
    sc.watch(0, ID_REC, buffer, buffer + e)
    job_id, _ = sc.decode(job_type, a, e, 4, 0, llrs=contents, tag=tag, gen=gen, in_addr=buffer, rntis=rntis,
                          flags=FLAG_ALT_TAG, kick=False)
    sc.emit("watchdesc", 1, job_id)
    sc.emit("kickgate", 0, delay)
    sc.emit("entered", job_id, 20000)
    sc.emit("swait", 100000)
    sc.done()
    sc.emit("beat", segment_id)
    sc.emit("racerule", job_id, segment_id, 1, 0)
    settle_tag(sc, tag)
    expect_buffer(sc, buffer, following)
    return following


def scenario_stream_reader_race(sc):
    stream_setup(sc)
    sc.emit("lat", ID_DESC, 2, 2)
    sc.emit("lat", ID_REC, 200, 200)
    job_type, a, e, rntis = tag_job(sc)
    tag = 7
    sc.arm(tag, e)
    contents = tag_segment(sc, job_type, a, e, rntis)
    segment_id = 1
    sc.stream(segment_id, tag, contents, gap=0)
    sc.emit("swait", 50000)
    segment_id += 1
    for delay in range(0, 49):
        contents = reader_race_round(sc, tag, contents, delay, segment_id)
        segment_id += 1
    sc.emit("racesummary")
    sc.emit("lat", ID_DESC, 2, 24)
    sc.emit("lat", ID_REC, 2, 24)
    sc.comment("the last generation still decodes")
    sc.decode(job_type, a, e, 8, 2, llrs=contents, tag=tag, gen=sc.generation[tag], in_addr=sc.tag_addr[tag],
              rntis=rntis)
    sc.emit("firstbeats", 0)
    sc.finish()


# ----------------------------------------------------------------------------
# SPC shortcut at the top level
# ----------------------------------------------------------------------------

SPC_ON = (True, True, True, True)
NO_SHORTCUTS = (False, False, False, False)


def enable_settings():
    """All 16 settings of CTRL bits 1 to 4, bit 1 (Rate-0) as the lowest."""
    return [tuple(bool(value >> bit & 1) for bit in range(4)) for value in range(16)]


def gray_order():
    settings = enable_settings()
    return [settings[value ^ (value >> 1)] for value in range(16)]


def spc_sizes(job_type, a, e, shortcuts=SPC_ON):
    """Leaf counts of the SPC nodes that the decode takes as shortcuts."""
    from gwmodel import construct
    code = construct.build(job_type, a, e, shortcuts)
    sizes = []
    for v in range(2, 2 * code.n_size):
        if code.node[v] != construct.NODE_SPC:
            continue
        parent = v // 2
        while parent >= 1 and code.node[parent] == construct.NODE_ORD:
            parent //= 2
        if parent == 0:
            sizes.append(code.n_size >> (v.bit_length() - 1))
    return sorted(sizes)


def spc_code(sc, job_type, n_log2, a_range, e_range, min_size=4, tries=2000):
    def fits(a, e):
        if not gwparams.fields_ok(job_type, a, e, 1, 1, sc.build):
            return False
        if gwparams.code_params(job_type, a, e)["n_log2"] != n_log2:
            return False
        sizes = spc_sizes(job_type, a, e)
        return bool(sizes) and sizes[-1] >= min_size

    for _ in range(tries):
        a = int(sc.rng.integers(a_range[0], a_range[1] + 1))
        e = int(sc.rng.integers(e_range[0], e_range[1] + 1))
        if fits(a, e):
            return a, e

    # few codes qualify at N = 32, so scan them all
    for a in range(a_range[0], a_range[1] + 1):
        for e in range(e_range[0], min(e_range[1], 4 * a + 64) + 1):
            if fits(a, e):
                return a, e
    raise RuntimeError(f"no code of type {job_type} with N = 2^{n_log2} and an SPC shortcut of {min_size} leaves")


def spc_decode_code(sc, n_log2):
    if sc.build == "handset":
        return DEC_DCI, *spc_code(sc, DEC_DCI, n_log2, (12, 140), (1 << (n_log2 - 1), min(2 << n_log2, 1728)))
    return DEC_UCI, *spc_code(sc, DEC_UCI, n_log2, (12, 359), (1 << (n_log2 - 1), min(2 << n_log2, 1087)))


def spc_decode(sc, job_type, a, e, list_size, ring, snr_db=None, **extra):
    """Decode with a random SNR and LLR shift, and for DCI a random RNTI list of which one entry is usually sent."""
    snr_db = float(sc.rng.choice([0.0, 2.0, 4.0, 8.0])) if snr_db is None else snr_db
    # a shift makes equal magnitudes, and so ties of the parity position, more likely
    shift = int(sc.rng.choice([0, 0, 1, 2, 3]))
    if job_type == DEC_DCI:
        rntis = [int(x) for x in sc.rng.integers(1, 0xFFFF, int(sc.rng.integers(1, 5)))]
        sent = rntis[int(sc.rng.integers(0, len(rntis)))] if sc.rng.random() < 0.8 else 0x1234
        _, llrs = sc.noisy_job(DEC_DCI, a, e, snr_db, rnti=sent)
        return sc.decode(job_type, a, e, list_size, ring, llrs=llrs, rntis=rntis, shift=shift, **extra)
    return sc.decode(job_type, a, e, list_size, ring, snr_db=snr_db, shift=shift, **extra)


def switch_job(sc, alternatives):
    """One job of the enable-switch traffic: any decode type, segmented UCI or an encode."""
    pick = sc.rng.random()
    ring = int(sc.rng.integers(0, 4))
    list_size = sc.random_list()
    if pick < 0.1:
        return random_encode(sc, ring=ring)
    if sc.build == "handset":
        if pick < 0.25:
            return sc.decode(DEC_PBCH, 32, 864, list_size, ring, snr_db=float(sc.rng.choice([0.0, 3.0])),
                             alternatives=alternatives)
        job_type, a, e = spc_decode_code(sc, int(sc.rng.integers(6, 10)))
    elif pick < 0.25:
        a, e = [(360, 1088), (401, 1300), (500, 2000), (1013, 2200), (1706, 4000)][int(sc.rng.integers(0, 5))]
        job_type = DEC_UCI
    elif pick < 0.35:
        job_type, a, e = DEC_UCI, *spc_code(sc, DEC_UCI, 7, (12, 19), (70, 160))
    else:
        job_type, a, e = spc_decode_code(sc, int(sc.rng.integers(5, 11)))
    return spc_decode(sc, job_type, a, e, list_size, ring, alternatives=alternatives)


def scenario_spc_ctrl_switch(sc):
    # CTRL bits 1 to 4 apply to jobs constructed after the write. A job
    # posted before a write may be constructed on either side of it, so
    # it is checked against the model under both settings, and jobs
    # posted after the write's response only against the new one.
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    order = gray_order()
    shuffled = enable_settings()
    sc.rng.shuffle(shuffled)
    order += shuffled
    sc.shortcuts = order[0]
    sc.setup(shortcuts=order[0])
    for step, setting in enumerate(order):
        sc.shortcuts = setting
        sc.comment(f"step {step}: shortcut enables {''.join(str(int(flag)) for flag in setting)} (Rate-0 first)")
        # every third write strobes byte 0 alone, the ring enables must stay
        sc.wr(REG_CTRL, sc.ctrl_value() if step % 3 else sc.ctrl_value() & 0xFF, strb=0xF if step % 3 else 0x1)
        following = order[step + 1] if step % 2 == 0 and step + 1 < len(order) else None
        for _ in range(int(sc.rng.integers(4, 8))):
            switch_job(sc, [following] if following else ())
        if following:
            sc.wait(int(sc.rng.integers(0, 400)))
        else:
            sc.done()
    sc.shortcuts = order[-1]
    sc.done()
    sc.emit("altsummary")
    sc.rd(REG_CTRL, sc.ctrl_value())
    sc.finish()


def scenario_spc_ctrl_storm(sc):
    # Three CTRL writes a few cycles apart while the jobs of a round are
    # being constructed. Every job must decode exactly as under one of the
    # four settings of the round, so a node map or cycle count built from
    # two settings at once fails.
    sc.start()
    settings = enable_settings()
    sc.shortcuts = settings[int(sc.rng.integers(0, 16))]
    sc.setup(shortcuts=sc.shortcuts)
    for round_index in range(24):
        first = sc.shortcuts
        storm = [settings[int(x)] for x in sc.rng.integers(0, 16, 3)]
        sc.comment(f"round {round_index}: " + " ".join("".join(str(int(flag)) for flag in setting)
                                                       for setting in [first] + storm))
        for _ in range(6):
            switch_job(sc, storm)
        sc.wait(int(sc.rng.integers(0, 600)))
        for setting in storm:
            sc.shortcuts = setting
            if sc.rng.random() < 0.25:
                # pause fetch and admission under the new setting for a while
                sc.wr(REG_CTRL, sc.ctrl_value(enable=0))
                sc.wait(int(sc.rng.integers(0, 200)))
            sc.wr(REG_CTRL, sc.ctrl_value())
            sc.wait(int(sc.rng.integers(0, 40)))
        sc.done()
    sc.emit("altsummary")
    sc.finish()


def scenario_spc_features(sc):
    sc.start()
    sc.setup(shortcuts=SPC_ON)
    if sc.build == "handset":
        sizes, job_type = range(6, 10), DEC_DCI
    else:
        sizes, job_type = range(5, 11), DEC_UCI
    sc.comment("every N with an SPC shortcut, L = 1 to 8")
    for n_log2 in sizes:
        for list_size in range(1, sc.list_max + 1):
            jt, a, e = spc_decode_code(sc, n_log2)
            spc_decode(sc, jt, a, e, list_size, list_size % 4)
    if sc.build == "handset":
        a, e = spc_code(sc, DEC_DCI, 8, (100, 140), (200, 260), min_size=32)
        sc.comment(f"32-leaf SPC shortcut, DCI A={a} E={e}")
        for list_size in (1, 2, 5, 8):
            spc_decode(sc, DEC_DCI, a, e, list_size, 1)
    else:
        sc.comment("parity-check payloads with SPC shortcuts after the last PC bit")
        for list_size in range(1, sc.list_max + 1):
            a, e = spc_code(sc, DEC_UCI, int(sc.rng.integers(7, 9)), (12, 19), (70, 250))
            spc_decode(sc, DEC_UCI, a, e, list_size, 0, snr_db=float(sc.rng.choice([1.0, 3.0, 6.0])))
        sc.comment("SPC-form nodes before the last PC bit, walked, and after it, taken as shortcuts")
        for list_size, (a, e) in zip((1, 2, 4, 8, 3, 8), ((16, 145), (16, 170), (17, 52), (18, 53), (19, 54), (17, 52))):
            spc_decode(sc, DEC_UCI, a, e, list_size, 3, snr_db=float(sc.rng.choice([1.0, 3.0, 6.0])))
        sc.comment("segmented payloads, odd A carries a filler bit")
        for list_size, (a, e) in zip((1, 2, 3, 4, 5, 6, 7, 8),
                                     ((360, 1088), (401, 1300), (500, 2000), (1013, 2200), (1706, 4000),
                                      (361, 1500), (777, 1800), (1500, 3000))):
            if not spc_sizes(DEC_UCI, a, e):
                raise RuntimeError(f"segmented A={a} E={e} has no SPC shortcut")
            sc.decode(DEC_UCI, a, e, list_size, 2, snr_db=float(sc.rng.choice([2.0, 4.0])))
        sc.comment("64-leaf SPC shortcuts at N = 1024")
        for list_size in (1, 4, 8):
            sc.decode(DEC_UCI, 501, 1024, list_size, 3, snr_db=3.0)
    sc.comment("every path fails CRC")
    fail_cases = (((DEC_DCI, 60, 400), (DEC_DCI, 40, 200), (DEC_PBCH, 32, 864)) if sc.build == "handset" else
                  ((DEC_UCI, 100, 400), (DEC_UCI, 40, 1000), (DEC_UCI, 12, 100), (DEC_UCI, 500, 2000)))
    for jt, a, e in fail_cases:
        if not spc_sizes(jt, a, e):
            raise RuntimeError(f"type {jt} A={a} E={e} has no SPC shortcut")
        rntis = (0x1A01, 0x2B02) if jt == DEC_DCI else ()
        for list_size in (1, 3, 8):
            for _ in range(50):
                llrs = noise_llrs(sc, e) if sc.rng.random() < 0.5 else sc.noisy_job(jt, a, e, 6.0, rnti=0x7777)[1]
                if expect_model(sc, jt, llrs, a, e, list_size, rntis, ST_CRC_FAIL):
                    break
            else:
                raise RuntimeError("noise keeps passing CRC in the model")
            sc.decode(jt, a, e, list_size, 1, llrs=llrs, rntis=rntis)
    sc.done()
    spc_combining(sc)
    sc.finish()


def spc_combining(sc):
    # soft combining in accumulate mode: PBCH over SS blocks in the handset
    # build, a repeated UCI transmission in the small-cell build
    tag = 2
    job_type, a, e = (DEC_PBCH, 32, 864) if sc.build == "handset" else (DEC_UCI, 100, 700)
    if not spc_sizes(job_type, a, e):
        raise RuntimeError("combining code has no SPC shortcut")
    buffer = sc.arm(tag, e, accumulate=True)
    sc.emit("zero", buffer, e)
    payload = sc.rng.integers(0, 2, a)
    _, bits = sc.codeword(job_type, a, e, payload=payload)
    contents = np.zeros(e, dtype=np.int8)
    for block in range(1, 4):
        received = sc.channel(bits, -3.0, 12.0)
        contents = accumulate(contents, received)
        sc.comment(f"block {block} accumulated into generation {block}")
        for list_size in (1, 4, 8):
            sc.decode(job_type, a, e, list_size, block % 4, llrs=contents, tag=tag, gen=block, in_addr=buffer)
        sc.stream(100 + block, tag, received)
        sc.emit("swait", 300000)
    sc.done()


def scenario_spc_deadline(sc):
    # The reference job gives the post-to-finish time of an idle block with
    # fixed memory latency. The register port's random AW and W order moves
    # a repeat of the same job by a few cycles, so probes are placed at
    # least JITTER cycles away from the limit wherever the outcome is fixed.
    from gwmodel import decoder
    jitter = 4
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.emit("cfg", "irqwait", 0x7FFFFFFF)
    sc.setup(shortcuts=SPC_ON)
    spc_off = (True, True, True, False)
    if sc.build == "handset":
        cases = [(DEC_DCI, 140, 864, 8), (DEC_PBCH, 32, 864, 4), (DEC_DCI, 40, 200, 1)]
    else:
        cases = [(DEC_UCI, 501, 1024, 8), (DEC_UCI, 100, 400, 2), (DEC_UCI, 400, 1200, 8), (DEC_UCI, 20, 64, 1)]
    for job_type, a, e, list_size in cases:
        rntis = (0x4321,) if job_type == DEC_DCI else ()
        _, llrs = sc.noisy_job(job_type, a, e, 6.0, rnti=rntis[0] if rntis else 0)
        on = decoder.decode_cycles(job_type, a, e, SPC_ON, fork=sc.fork)
        off = decoder.decode_cycles(job_type, a, e, spc_off, fork=sc.fork)
        if off - on <= 2 * jitter or not spc_sizes(job_type, a, e):
            raise RuntimeError(f"type {job_type} A={a} E={e}: SPC saves too few cycles")
        in_addr = sc.alloc(max(e, 16))
        sc.mem(in_addr, pack_bytes(llrs))
        sc.comment(f"type {job_type} A={a} E={e} L={list_size}: D = {on} with SPC, {off} without")

        def settle():
            # the consumer's register writes after a completion would delay the next kick
            sc.done()
            sc.wait(300)

        def probe(setting, ref, delta, status, may_miss=False):
            sc.shortcuts = setting
            job_id, words = sc.decode(job_type, a, e, list_size, 0, llrs=llrs, rntis=rntis, in_addr=in_addr,
                                      post=False, status=status)
            if may_miss:
                sc.emit("alt", job_id, ST_DEADLINE, 0, 0, 0, 0, 0, 0, 0, 0)
            sc.emit("postrel", 0, ref, delta & 0xFFFFFFFF, *words)
            settle()
            return job_id

        refs = {}
        for name, setting in (("on", SPC_ON), ("off", spc_off)):
            sc.shortcuts = setting
            sc.wr(REG_CTRL, sc.ctrl_value())
            sc.wait(300)
            refs[name], _ = sc.decode(job_type, a, e, list_size, 0, llrs=llrs, rntis=rntis, in_addr=in_addr)
            settle()
            sc.comment(f"SPC {name}: admitted {jitter} cycles past the limit, either way at it, rejected below")
            sc.emit("slack", probe(setting, refs[name], jitter, None), 0, 2 * jitter)
            for delta in (0, 1, 2):
                sc.emit("slack", probe(setting, refs[name], delta, None, may_miss=True), 0, delta + jitter)
            probe(setting, refs[name], -jitter - 1, ST_DEADLINE)
        sc.comment("the SPC decode's deadline is out of reach without SPC")
        probe(spc_off, refs["on"], jitter, ST_DEADLINE)
        probe(spc_off, refs["on"], off - on - 2 * jitter - 1, ST_DEADLINE)
        sc.shortcuts = SPC_ON
        sc.wr(REG_CTRL, sc.ctrl_value())
        sc.wait(300)
        sc.emit("slack", probe(SPC_ON, refs["on"], jitter, None), 0, 2 * jitter)
    sc.emit("altsummary")
    sc.rd(REG_CNT["MISS"], 0)
    sc.finish()


def spc_traffic(sc, tag, count):
    length = 864 if sc.build == "handset" else 1000
    buffer = sc.arm(tag, length)
    job_type, a = (DEC_PBCH, 32) if sc.build == "handset" else (DEC_UCI, 100)
    _, llrs = sc.noisy_job(job_type, a, length)
    gen = sc.generation.get(tag, 0) + 1
    sc.decode(job_type, a, length, sc.list_max, 0, llrs=llrs, tag=tag, gen=gen, in_addr=buffer)
    sc.stream(sc.next_job, tag, llrs, gap=30)
    for _ in range(count):
        long_decode(sc, ring=int(sc.rng.integers(0, 4)))
        jt, a, e = spc_decode_code(sc, int(sc.rng.integers(6, 10)))
        spc_decode(sc, jt, a, e, sc.random_list(), int(sc.rng.integers(0, 4)))
    random_encode(sc)


def scenario_spc_reset(sc):
    # Odd rounds write CTRL in the first cycle after reset (the four
    # shortcut enables, block disabled, so the rings can be programmed) and
    # read it back. Even rounds read ID first, check that CTRL is zero and
    # run the next jobs with every shortcut enable clear.
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup(shortcuts=SPC_ON)
    events = [(EV_NOW, 0), (EV_R, None), (EV_B, None), (EV_S_INNER, None), (EV_R_INNER, None), (EV_NOW, 0),
              (EV_AW, None), (EV_W_INNER, None)]
    for round_index, (event, nth) in enumerate(events):
        sc.shortcuts = SPC_ON
        sc.wr(REG_CTRL, sc.ctrl_value())
        busy = REG_CNT["BUSY0"] if round_index % 2 else REG_CNT["BUSY1"]
        sc.wr(busy, 0)
        spc_traffic(sc, 1, 3)
        if event != EV_S_INNER:
            # a decode runs when the reset comes, or the trigger beat follows one
            sc.poll(busy, 0, equal=False)
        if event == EV_NOW:
            sc.wait(int(sc.rng.integers(0, 600)))
            sc.rd(REG_STATUS, 0, 0x10)
        nth = int(sc.rng.integers(1, 12)) if nth is None else nth
        hold = int(sc.rng.integers(1, 8))
        first_write = round_index % 2 == 1
        if first_write:
            sc.emit("resetw", event, nth, hold, REG_CTRL, 0x1E)
            sc.generation = {}
            sc.rd(REG_CTRL, 0x1E)
        else:
            sc.reset(event, nth, hold)
            sc.rd(REG_CTRL, 0)
        sc.rd(REG_STATUS, 0x10, 0x1F1F)
        sc.rd(tag_reg(1, TAG_STATE), 0)
        sc.rd(REG_ERR_STATUS, 0)
        if first_write:
            sc.shortcuts = SPC_ON
            sc.setup(shortcuts=SPC_ON)
            sc.rd(REG_CTRL, sc.ctrl_value())
        else:
            sc.shortcuts = NO_SHORTCUTS
            sc.setup(shortcuts=NO_SHORTCUTS)
        spc_traffic(sc, 1, 2)
        sc.done()
    sc.finish()


def scenario_reset_clock_stopped(sc):
    # rst_ni falls while the clock is stopped low in mid-traffic, so only
    # an asynchronous reset can clear the outputs before the next edge
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup(shortcuts=SPC_ON)
    for _ in range(6):
        sc.shortcuts = SPC_ON
        sc.wr(REG_CTRL, sc.ctrl_value())
        sc.wr(REG_CNT["BUSY0"], 0)
        spc_traffic(sc, 1, 3)
        sc.poll(REG_CNT["BUSY0"], 0, equal=False)
        sc.wait(int(sc.rng.integers(0, 2000)))
        sc.emit("areset", int(sc.rng.integers(1, 8)))
        sc.generation = {}
        sc.rd(REG_CTRL, 0)
        sc.rd(REG_STATUS, 0x10, 0x1F1F)
        sc.rd(REG_ERR_STATUS, 0)
        sc.setup(shortcuts=SPC_ON)
        spc_traffic(sc, 1, 2)
        sc.done()
    sc.finish()


def scenario_spc_random(sc):
    # SPC on, the other three enables drawn per seed
    sc.start(near_wrap=bool(sc.rng.random() < 0.3))
    gaps = [int(x) for x in sc.rng.integers(0, 35, 5)]
    sc.emit("bp", *gaps)
    sc.emit("cfg", "litebp", int(sc.rng.integers(0, 30)))
    setting = tuple(bool(x) for x in sc.rng.integers(0, 2, 3)) + (True,)
    sc.comment(f"shortcut enables {''.join(str(int(flag)) for flag in setting)} (Rate-0 first)")
    sc.setup(shortcuts=setting, coalesce=int(sc.rng.integers(1, 5)))
    tag = int(sc.rng.integers(0, 16))
    length = 864 if sc.build == "handset" else 1000
    buffer = sc.arm(tag, length)
    for round_index in range(4):
        for _ in range(int(sc.rng.integers(6, 12))):
            switch_job(sc, ())
        job_type, a = (DEC_PBCH, 32) if sc.build == "handset" else (DEC_UCI, int(sc.rng.integers(20, 300)))
        _, llrs = sc.noisy_job(job_type, a, length, float(sc.rng.choice([1.0, 4.0])))
        gen = sc.generation.get(tag, 0) + 1
        sc.decode(job_type, a, length, sc.random_list(), int(sc.rng.integers(0, 4)), llrs=llrs, tag=tag,
                  gen=gen, in_addr=buffer)
        sc.stream(sc.next_job, tag, llrs, gap=int(sc.rng.integers(0, 40)))
        sc.emit("swait", 400000)
        if round_index % 2:
            sc.done()
    sc.finish()


# ----------------------------------------------------------------------------
# List sizes and the list field
# ----------------------------------------------------------------------------

def scenario_list_sweep(sc):
    sc.start()
    sc.setup()
    sizes = list(range(6, 10)) if sc.build == "handset" else list(range(5, 11))
    for list_size in range(1, sc.list_max + 1):
        sc.comment(f"L = {list_size}")
        for step in range(2):
            random_decode(sc, n_log2=sizes[(2 * list_size + step) % len(sizes)], list_size=list_size)
    sc.finish()


def scenario_list_ties(sc):
    # a large LLR shift leaves many equal magnitudes, so path metrics tie often
    sc.start()
    sc.setup()
    sizes = list(range(6, 10)) if sc.build == "handset" else list(range(5, 11))
    for list_size in range(max(1, sc.list_max - 7), sc.list_max + 1):
        sc.comment(f"L = {list_size}")
        for n_log2 in sizes:
            job_type = DEC_DCI if sc.build == "handset" else DEC_UCI
            a, e = dci_code(sc, n_log2) if sc.build == "handset" else uci_code(sc, n_log2)
            rntis = (int(sc.rng.integers(1, 0xFFF0)),) if sc.build == "handset" else ()
            _, llrs = sc.noisy_job(job_type, a, e, float(sc.rng.choice([-1.0, 1.0, 3.0])),
                                   rnti=rntis[0] if rntis else 0)
            sc.decode(job_type, a, e, list_size, int(sc.rng.integers(0, 4)), llrs=llrs, rntis=rntis,
                      shift=int(sc.rng.integers(3, 8)))
    sc.finish()


def record_key(result):
    return (int(result["status"]), int(result["rnti_idx"]), int(result["metric"]), int(result["gap"]),
            tuple(int(bit) for bit in result["payload"]), int(result.get("metric2", 0)), int(result.get("gap2", 0)))


def scenario_list_discriminate(sc):
    # keep only decodes whose record changes at L - 1, at L + 1 and at 8, so each job pins its list size
    from gwmodel import decoder
    sc.start()
    sc.setup()
    handset = sc.build == "handset"
    job_type = DEC_DCI if handset else DEC_UCI
    sizes = list(range(6, 10)) if handset else list(range(5, 11))

    def model(llrs, a, e, list_size, rntis, shift):
        return record_key(decoder.decode(job_type, llrs, a, e, list_size, list(rntis), llr_shift=shift,
                                         shortcuts=sc.shortcuts, fork=sc.fork))

    for list_size in range(2, sc.list_max + 1):
        neighbours = {list_size - 1, min(list_size + 1, sc.list_max), 8} - {list_size}
        for _ in range(3000):
            n_log2 = sizes[int(sc.rng.integers(0, len(sizes)))]
            a, e = dci_code(sc, n_log2) if handset else uci_code(sc, n_log2)
            rntis = (int(sc.rng.integers(1, 0xFFF0)),) if handset else ()
            shift = int(sc.rng.choice([0, 0, 1, 2]))
            _, llrs = sc.noisy_job(job_type, a, e, float(sc.rng.uniform(-2.0, 2.0)), rnti=rntis[0] if rntis else 0)
            key = model(llrs, a, e, list_size, rntis, shift)
            if all(model(llrs, a, e, other, rntis, shift) != key for other in neighbours):
                break
        else:
            raise RuntimeError(f"no decode found whose record pins L = {list_size}")
        sc.comment(f"L = {list_size}, record differs at L = {', '.join(str(x) for x in sorted(neighbours))}")
        sc.decode(job_type, a, e, list_size, int(sc.rng.integers(0, 4)), llrs=llrs, rntis=rntis, shift=shift)
    sc.finish()


def list_field_decode(sc, field, ring, **extra):
    """Decode with a given list field, checked against the model or expected INVALID."""
    handset = sc.build == "handset"
    job_type = DEC_DCI if handset else DEC_UCI
    list_size = list_of_field(field, sc.list_max)
    if gwparams.fields_ok(job_type, 40, 200, list_size or field, 1, sc.build) != bool(list_size):
        raise RuntimeError(f"model and list field rule disagree on field {field} in the {sc.build} build")
    if not list_size:
        rntis = (0x5A5A,) if handset else ()
        return sc.decode(job_type, 40, 200, field, ring, rntis=rntis, status=ST_INVALID, **extra)
    n_log2 = int(sc.rng.integers(6, 10)) if handset else int(sc.rng.integers(5, 11))
    a, e = dci_code(sc, n_log2) if handset else uci_code(sc, n_log2)
    rntis = (int(sc.rng.integers(1, 0xFFF0)),) if handset else ()
    _, llrs = sc.noisy_job(job_type, a, e, float(sc.rng.choice([2.0, 4.0, 8.0])), rnti=rntis[0] if rntis else 0)
    return sc.decode(job_type, a, e, list_size, ring, llrs=llrs, rntis=rntis, **extra)


def scenario_list_field(sc):
    handset = sc.build == "handset"
    sc.start()
    sc.setup()
    sc.comment("BUILD: build number, list size limit (0 stands for 16), release")
    sc.rd(REG_BUILD, sc.cfg["id"], 0xF)
    sc.rd(REG_BUILD, (sc.list_max & 0xF) << 16, 0xF << 16)
    sc.rd(REG_BUILD, RELEASE << 28, 0xF << 28)
    sc.rd(REG_BUILD, build_value(sc))

    sc.comment("list field 0, then 9 to 15")
    for field in (0, *range(9, 16)):
        list_field_decode(sc, field, int(sc.rng.integers(0, 4)))
    sc.done()
    sc.comment("list fields 1 to 8 after them")
    for field in range(1, 9):
        list_field_decode(sc, field, int(sc.rng.integers(0, 4)))
    sc.done()

    sc.comment("encode jobs ignore the list field")
    for field in (0, 3, 9, 15):
        def set_field(words, field=field):
            words[0] |= field << 4
        if handset:
            sc.encode(ENC_UCI, 100, 600, field % 4, before_post=set_field)
        else:
            sc.encode(ENC_DCI, 60, 432, field % 4, rnti=int(sc.rng.integers(1, 0xFFFF)), before_post=set_field)
    sc.done()

    sc.comment("release 1.1 descriptors with tag_en set (word 0 bit 8)")
    job_type, a, e = (DEC_DCI, 60, 432) if handset else (DEC_UCI, 60, 432)
    rntis = (0x3C3C,) if handset else ()
    tag = 6
    buffer = sc.arm(tag, e)
    fields = [1, 2, 5, 8] + ([0, 9, 15] if sc.list_max >= 16 else [0, 9])
    for segment, field in enumerate(fields, start=1):
        list_size = list_of_field(field, sc.list_max)
        _, llrs = sc.noisy_job(job_type, a, e, 4.0, rnti=rntis[0] if rntis else 0)
        gen = sc.stream(segment, tag, llrs)
        sc.emit("swait", 50000)
        sc.poll(tag_reg(tag, TAG_STATE), 0x100 | (gen & 0xFF), 0x3FF)
        if list_size:
            sc.decode(job_type, a, e, list_size, segment % 4, llrs=llrs, tag=tag, gen=gen, in_addr=buffer,
                      rntis=rntis)
        else:
            sc.decode(job_type, a, e, field, segment % 4, tag=tag, gen=gen, in_addr=buffer, rntis=rntis,
                      status=ST_INVALID)
        sc.done()
    sc.finish()


# ----------------------------------------------------------------------------
# Adaptive list size
# ----------------------------------------------------------------------------

def adapt_start(sc, **setup):
    sc.adaptive = True
    sc.start()
    sc.setup(**setup)


def adapt_code(sc):
    """Smallest decode code of the build with a CRC long enough that noise fails it."""
    if sc.build == "handset":
        return DEC_DCI, 12, 64
    return DEC_UCI, 30, 100


def adapt_pairs(sc):
    """List size and first list size pairs, a = 2 to 5."""
    pairs = [(2, 1), (4, 1), (4, 2), (4, 3), (8, 1), (8, 2), (8, 3), (8, 4), (8, 5), (8, 7)]
    if sc.list_max >= 16:
        pairs += [(16, 1), (16, 2), (16, 4), (16, 8), (16, 15), (12, 5), (9, 8), (15, 1)]
    return pairs


def adapt_model(sc, job_type, llrs, a, e, list_size, first_list, rntis=(), shift=0):
    from gwmodel import decoder
    return decoder.decode(job_type, np.asarray(llrs, dtype=np.int8), a, e, list_size, list(rntis), llr_shift=shift,
                          shortcuts=sc.shortcuts, fork=sc.fork, first_list=first_list)


def adapt_search(sc, job_type, a, e, list_size, first_list, attempt, status=ST_OK, rntis=(), sent=0, rnti_idx=None,
                 snr=(-3.0, 3.0), tries=6000):
    """LLRs whose first passing attempt is the given one, or that fail every attempt."""
    for _ in range(tries):
        if status == ST_CRC_FAIL and job_type != DEC_DCI:
            llrs = noise_llrs(sc, e)
        else:
            low, high = (6.0, 12.0) if attempt == 1 and status == ST_OK else snr
            _, llrs = sc.noisy_job(job_type, a, e, float(sc.rng.uniform(low, high)), rnti=sent)
        result = adapt_model(sc, job_type, llrs, a, e, list_size, first_list, rntis)
        if int(result["attempt"]) != attempt or int(result["status"]) != status:
            continue
        if rnti_idx is not None and int(result["rnti_idx"]) != rnti_idx:
            continue
        return llrs
    raise RuntimeError(f"no LLRs of type {job_type} A={a} E={e} end at attempt {attempt} of L_1 = {first_list}, "
                       f"L = {list_size} with status {status}")


def adapt_job(sc, list_size, first_list, attempt, status=ST_OK, ring=None, code=None, **extra):
    job_type, a, e = code or adapt_code(sc)
    rntis, sent = (), 0
    if job_type == DEC_DCI:
        rntis = (int(sc.rng.integers(1, 0xFFF0)),)
        sent = rntis[0] if status == ST_OK else rntis[0] ^ 0x0101
    llrs = adapt_search(sc, job_type, a, e, list_size, first_list, attempt, status, rntis, sent)
    ring = int(sc.rng.integers(0, 4)) if ring is None else ring
    return sc.decode(job_type, a, e, list_size, ring, llrs=llrs, rntis=rntis, first_list=first_list, **extra)


def scenario_adapt_first(sc):
    adapt_start(sc)
    for list_size, first_list in adapt_pairs(sc):
        sc.comment(f"L = {list_size}, L_1 = {first_list}: the first attempt passes")
        adapt_job(sc, list_size, first_list, 1)
        adapt_job(sc, list_size, first_list, 1)
    sc.comment("fixed-list jobs among them report L")
    for list_size in sorted({pair[0] for pair in adapt_pairs(sc)}):
        adapt_job(sc, list_size, 0, 1)
    sc.finish()


def adapt_later_cases(sc):
    cases = [(8, 1), (8, 3), (4, 1), (8, 4)]
    if sc.list_max >= 16:
        cases += [(16, 1), (16, 3), (12, 5)]
    return cases


def scenario_adapt_later(sc):
    adapt_start(sc)
    for list_size, first_list in adapt_later_cases(sc):
        count = len(attempt_sizes(first_list, list_size))
        for attempt in range(2, count + 1):
            sc.comment(f"L = {list_size}, L_1 = {first_list}: attempts 1 to {attempt - 1} fail, attempt {attempt} "
                       f"passes")
            for _ in range(2):
                adapt_job(sc, list_size, first_list, attempt)
    sc.finish()


def scenario_adapt_fail(sc):
    adapt_start(sc)
    if sc.build == "handset":
        sc.comment("DCI candidates on noise run every attempt")
        for list_size, first_list in ((8, 1), (8, 2), (4, 1)):
            count = len(attempt_sizes(first_list, list_size))
            for _ in range(2):
                rntis = [int(x) for x in sc.rng.integers(1, 0xFFFF, 4)]
                llrs = noise_llrs(sc, 108)
                result = adapt_model(sc, DEC_DCI, llrs, 30, 108, list_size, first_list, rntis)
                if int(result["status"]) != ST_CRC_FAIL or int(result["attempt"]) != count:
                    raise RuntimeError("noise passes CRC in the model")
                sc.decode(DEC_DCI, 30, 108, list_size, 3, llrs=llrs, rntis=rntis, first_list=first_list)
    for list_size, first_list in adapt_pairs(sc) + [(8, 0), (sc.list_max, 0)]:
        count = len(attempt_sizes(first_list, list_size))
        sc.comment(f"L = {list_size}, L_1 = {first_list}: every attempt fails, CRC_FAIL from the attempt at L")
        adapt_job(sc, list_size, first_list, count, ST_CRC_FAIL)
    sc.done()
    sc.comment("a passing job between failing ones on each core")
    for _ in range(2):
        adapt_job(sc, 8, 1, 4, ST_CRC_FAIL, ring=0)
        adapt_job(sc, 8, 1, 1, ring=0)
        adapt_job(sc, 8, 2, 3, ST_CRC_FAIL, ring=0)
    sc.finish()


def scenario_adapt_dci(sc):
    # a pass for any RNTI entry stops the job
    adapt_start(sc)
    a, e = 40, 200
    rntis = (0x1A01, 0x2B02, 0x3C03, 0x4D04)
    for count in (4, 3, 2):
        for index in range(count):
            for list_size, first_list, attempt in ((8, 1, 1), (8, 1, 2 + (index + count) % 3), (4, 2, 2)):
                sc.comment(f"{count} RNTI entries, entry {index} sent, L = {list_size}, L_1 = {first_list}, "
                           f"attempt {attempt} passes")
                llrs = adapt_search(sc, DEC_DCI, a, e, list_size, first_list, attempt, ST_OK, rntis[:count],
                                    rntis[index], rnti_idx=index)
                sc.decode(DEC_DCI, a, e, list_size, index, llrs=llrs, rntis=rntis[:count], first_list=first_list)
    sc.comment("RNTI outside the list: every attempt fails")
    for list_size, first_list in ((8, 1), (8, 3), (4, 1)):
        count = len(attempt_sizes(first_list, list_size))
        llrs = adapt_search(sc, DEC_DCI, a, e, list_size, first_list, count, ST_CRC_FAIL, rntis, 0x7777)
        sc.decode(DEC_DCI, a, e, list_size, 1, llrs=llrs, rntis=rntis, first_list=first_list)
    sc.finish()


def scenario_adapt_pbch(sc):
    adapt_start(sc)
    code = (DEC_PBCH, 32, 864)
    for list_size, first_list in ((8, 1), (8, 2), (4, 1)):
        count = len(attempt_sizes(first_list, list_size))
        for attempt in range(1, count + 1):
            sc.comment(f"PBCH, L = {list_size}, L_1 = {first_list}, attempt {attempt} passes")
            llrs = adapt_search(sc, *code, list_size, first_list, attempt, snr=(-7.0, -2.0))
            sc.decode(*code, list_size, attempt % 4, llrs=llrs, first_list=first_list)
        sc.comment(f"PBCH, L = {list_size}, L_1 = {first_list}, every attempt fails")
        llrs = adapt_search(sc, *code, list_size, first_list, count, ST_CRC_FAIL)
        sc.decode(*code, list_size, 2, llrs=llrs, first_list=first_list)
    sc.finish()


def segment_search(sc, a, e, list_size, first_list, targets):
    """Segmented UCI LLRs whose segments end at the given attempts (0 for every attempt failing)."""
    from gwmodel import encoder
    code = gwparams.code_params(DEC_UCI, a, e)
    half = code["e_seg"]
    payload = sc.rng.integers(0, 2, a)
    bits = np.asarray(encoder.encode(ENC_UCI, payload, e), dtype=np.int64)
    llrs = noise_llrs(sc, e)
    count = len(attempt_sizes(first_list, list_size))
    for index, target in enumerate(targets):
        part = slice(index * half, (index + 1) * half)
        for _ in range(6000):
            if target == 0:
                llrs[part] = noise_llrs(sc, half)
            else:
                snr = float(sc.rng.uniform(6.0, 12.0) if target == 1 else sc.rng.uniform(-3.0, 3.0))
                llrs[part] = sc.channel(bits[part], snr, 16.0)
            piece = adapt_model(sc, DEC_UCI, llrs, a, e, list_size, first_list)["segments"][index]
            want = (count, ST_CRC_FAIL) if target == 0 else (target, ST_OK)
            if (int(piece["attempt"]), int(piece["status"])) == want:
                break
        else:
            raise RuntimeError(f"no segment {index + 1} LLRs end at attempt {target}")
    return llrs


def scenario_adapt_segmented(sc):
    # Each segment makes its own attempts at the same first list size. The
    # two segments may run on one core, one after the other, so the record's
    # finish may belong to either of them.
    adapt_start(sc)
    a, e = 360, 1088
    cases = [(8, 1, (1, 3)), (8, 1, (3, 1)), (8, 1, (2, 4)), (8, 1, (4, 2)), (8, 1, (1, 0)), (8, 1, (0, 2)),
             (8, 2, (1, 2)), (8, 2, (3, 1)), (8, 1, (1, 1)), (8, 1, (0, 0))]
    if sc.list_max >= 16:
        cases += [(16, 1, (1, 5)), (16, 1, (5, 1)), (16, 1, (2, 4)), (16, 1, (3, 0)), (16, 4, (3, 1))]
    for list_size, first_list, targets in cases:
        sc.comment(f"L = {list_size}, L_1 = {first_list}, segments end at attempts {targets} (0: all fail)")
        llrs = segment_search(sc, a, e, list_size, first_list, targets)
        sc.decode(DEC_UCI, a, e, list_size, int(sc.rng.integers(0, 4)), llrs=llrs, first_list=first_list)
        sc.done()

    # Long fixed-list jobs, one per core, each leave one job slot free, so
    # the segments are placed on the two cores that finish first and start
    # 4 cycles after the job on their core. The blockers are posted 500 cycles apart
    # to give the segments different starts. With the earlier segment
    # running every attempt and the later one passing at once, the
    # predicted finish of the record is that of one segment and the actual
    # finish that of the other.
    list_size = sc.list_max
    count = len(attempt_sizes(1, list_size))
    for targets in ((count, 1), (1, count), (0, 2), (2, 0)):
        sc.comment(f"segments on two cores behind fixed-list jobs, ending at attempts {targets} (0: all fail)")
        blockers = []
        for _ in range(core_count(sc)):
            blockers.append(sc.decode(DEC_UCI, 501, 1024, list_size, 0, snr_db=10.0)[0])
            sc.wait(500)
        llrs = segment_search(sc, a, e, list_size, 1, targets)
        job_id, _ = sc.decode(DEC_UCI, a, e, list_size, 0, llrs=llrs, first_list=1, flags=FLAG_SEGTIME)
        sc.done()
        sc.emit("segtime", job_id, *blockers[:2])

    # Pairs of long jobs on the same LLRs fill both job slots of every core
    # but the last, so both segments go to the last core. Segment 2 keeps its start after
    # segment 1 finishes early, so the record's finish is that of segment 2
    # only when segment 2 has not moved up.
    shared = []
    for _ in range(core_count(sc) - 1):
        _, blocker_llrs = sc.noisy_job(DEC_UCI, 501, 1024, 10.0)
        blocker_addr = sc.alloc(1024)
        sc.mem(blocker_addr, pack_bytes(blocker_llrs))
        shared.append((blocker_llrs, blocker_addr))
    for targets in ((1, count), (1, 2), (2, 0)):
        sc.comment(f"segments on one core, ending at attempts {targets} (0: all fail)")
        pairs = [[sc.decode(DEC_UCI, 501, 1024, list_size, 0, llrs=blocker_llrs, in_addr=blocker_addr)[0]
                  for _ in range(2)] for blocker_llrs, blocker_addr in shared]
        llrs = segment_search(sc, a, e, list_size, 1, targets)
        job_id, _ = sc.decode(DEC_UCI, a, e, list_size, 0, llrs=llrs, first_list=1)
        sc.done()
        for pair in pairs:
            sc.emit("core", pair[0], pair[1], 1)
            sc.emit("core", pair[0], job_id, 0)
        sc.emit("oncore", job_id, core_count(sc) - 1)
    sc.finish()


def timed_setup(sc):
    # an idle block with fixed memory latency repeats a job's timing to within a few cycles
    sc.adaptive = True
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.emit("cfg", "irqwait", 0x7FFFFFFF)
    sc.setup()


def settle(sc):
    # the consumer's register writes after a completion would delay the next kick
    sc.done()
    sc.wait(300)


def timed_code(sc):
    if sc.build == "handset":
        return DEC_DCI, 30, 108, (0x2468,)
    return DEC_UCI, 30, 100, ()


def scenario_adapt_deadline(sc):
    # Deadlines are set from a fixed-list reference job of the same code. A
    # deadline that D_w misses and D meets runs the job once at L, and one
    # that D misses gives DEADLINE.
    jitter = 4
    timed_setup(sc)
    codes = [timed_code(sc)]
    codes.append((DEC_DCI, 140, 864, (0x1357,)) if sc.build == "handset" else (DEC_UCI, 501, 1024, ()))
    rejected = 0
    for job_type, a, e, rntis in codes:
        from gwmodel import decoder
        cycles = decoder.decode_cycles(job_type, a, e, sc.shortcuts, fork=sc.fork)
        _, clean = sc.noisy_job(job_type, a, e, 10.0, rnti=rntis[0] if rntis else 0)
        in_addr = sc.alloc(max(e, 16))
        sc.mem(in_addr, pack_bytes(clean))

        def probe(list_size, first_list, ref, delta, status=None, once=False):
            job_id, words = sc.decode(job_type, a, e, list_size, 0, llrs=clean, rntis=rntis, in_addr=in_addr,
                                      post=False, status=status, first_list=first_list, once=once)
            sc.emit("postrel", 0, ref, delta & 0xFFFFFFFF, *words)
            settle(sc)
            return job_id

        pairs = [(8, 1), (8, 4), (4, 2)] + ([(16, 1), (16, 15)] if sc.list_max >= 16 else [])
        for list_size, first_list in pairs[:2] if a > 100 else pairs:
            count = len(attempt_sizes(first_list, list_size))
            extra = attempt_cycles(cycles, count) - cycles
            sc.comment(f"type {job_type} A={a} E={e} L={list_size} L_1={first_list}: D = {cycles}, "
                       f"D_w = {cycles + extra}")
            ref, _ = sc.decode(job_type, a, e, list_size, 0, llrs=clean, rntis=rntis, in_addr=in_addr)
            settle(sc)
            sc.comment("D_w fits with a few cycles to spare")
            sc.emit("slack", probe(list_size, first_list, ref, extra + jitter), 0, 2 * jitter)
            sc.comment("D fits and D_w does not, so the job runs once at L")
            for delta in (jitter, extra // 2, extra - jitter - 1):
                sc.emit("slack", probe(list_size, first_list, ref, delta, once=True), delta - jitter, delta + jitter)
            sc.comment("the same deadline is met by the fixed-list job")
            sc.emit("slack", probe(list_size, 0, ref, extra // 2), extra // 2 - jitter, extra // 2 + jitter)
            sc.comment("D does not fit")
            probe(list_size, first_list, ref, -jitter - 1, ST_DEADLINE)
            rejected += 1
        if a > 100:
            budget = 3500 if sc.build != "handset" else 2000
            sc.comment(f"a budget of {budget} cycles after S that only a single attempt meets")
            ref, _ = sc.decode(job_type, a, e, sc.list_max, 0, llrs=clean, rntis=rntis, in_addr=in_addr)
            settle(sc)
            delta = budget - cycles
            sc.emit("slack", probe(sc.list_max, 1, ref, delta, once=True), delta - jitter, delta + jitter)
    sc.rd(REG_CNT["DEADLINE"], rejected)
    sc.finish()


def long_failing(sc, ring):
    """Adaptive job that fails every attempt and holds its core for D_w."""
    code = (DEC_DCI, 140, 864) if sc.build == "handset" else (DEC_UCI, 100, 400)
    count = len(attempt_sizes(1, sc.list_max))
    return adapt_job(sc, sc.list_max, 1, count, ST_CRC_FAIL, ring=ring, code=code)[0]


def clean_timed_job(sc):
    job_type, a, e, rntis = timed_code(sc)
    _, clean = sc.noisy_job(job_type, a, e, 10.0, rnti=rntis[0] if rntis else 0)
    in_addr = sc.alloc(max(e, 16))
    sc.mem(in_addr, pack_bytes(clean))
    return (job_type, a, e), rntis, clean, in_addr


def scenario_adapt_early_admit(sc):
    # A long failing job holds one core while the jobs under test use the
    # other. A job posted after job A's early finish meets a deadline that
    # A's worst-case finish would miss, and starts before it.
    jitter = 4
    timed_setup(sc)
    code, rntis, clean, in_addr = clean_timed_job(sc)
    ref, _ = sc.decode(*code, sc.list_max, 0, llrs=clean, rntis=rntis, in_addr=in_addr)
    settle(sc)

    for first_list in (1, 2):
        sc.comment(f"admitted after the early finish of a job with L_1 = {first_list}")
        sc.wr(REG_CNT["DONE"], 0)
        hold = long_failing(sc, 0)
        sc.wait(600)
        early, _ = adapt_job(sc, sc.list_max, first_list, 1, ring=0, code=code)
        sc.poll(REG_CNT["DONE"], 0, equal=False)
        job_id, words = sc.decode(*code, sc.list_max, 0, llrs=clean, rntis=rntis, in_addr=in_addr, post=False)
        sc.emit("postrel", 0, ref, jitter, *words)
        settle(sc)
        sc.emit("slack", job_id, 0, 2 * jitter)
        sc.emit("core", hold, early, 0)
        sc.emit("core", early, job_id, 1)
        sc.emit("startgap", early, job_id, 1, ADMIT_LATENCY, 2000)
        sc.emit("startgap", early, job_id, 0, -100000, -1)

    sc.comment("a job queued behind one that runs every attempt starts 4 cycles after its finish")
    count = len(attempt_sizes(1, sc.list_max))
    for status in (ST_CRC_FAIL, ST_OK):
        hold = long_failing(sc, 0)
        others = [long_failing(sc, 0) for _ in range(core_count(sc) - 2)]
        sc.wait(600)
        last, _ = adapt_job(sc, sc.list_max, 1, count, status, ring=0, code=code)
        # admitted first, so the earlier worst-case finish of its core decides where the next job goes
        sc.wait(300)
        queued, _ = adapt_job(sc, sc.list_max, 1, 1, ring=0, code=code)
        settle(sc)
        for other in [hold, *others]:
            sc.emit("core", other, last, 0)
        sc.emit("core", last, queued, 1)
        sc.emit("startgap", last, queued, 0, ATTEMPT_GAP, ATTEMPT_GAP)
    sc.finish()


def scenario_adapt_hold(sc):
    # Two adaptive jobs on the same LLRs share a half, so the second runs on
    # the core of the first. Both pass at their first attempt, and the
    # second is admitted once the first is done, a few cycles after its
    # actual finish and long before its worst-case finish.
    timed_setup(sc)
    code, rntis, clean, in_addr = clean_timed_job(sc)
    for first_list in (1, 2, 4, 1, 2, 4):
        job_type, a, e = code
        if int(adapt_model(sc, job_type, clean, a, e, sc.list_max, first_list, rntis)["attempt"]) != 1:
            raise RuntimeError("the clean job does not pass at its first attempt")
        sc.comment(f"L_1 = {first_list}, both jobs pass at their first attempt")
        first, second = (sc.decode(*code, sc.list_max, 0, llrs=clean, rntis=rntis, in_addr=in_addr,
                                   first_list=first_list)[0] for _ in range(2))
        settle(sc)
        sc.emit("core", first, second, 1)
        sc.emit("startgap", first, second, 1, ADMIT_LATENCY, 20)
    sc.finish()


def scenario_adapt_pdcch48(sc):
    # A blind search of 48 candidates with L_1 = 1 and L = 8, each due a
    # budget of cycles after its post. Candidates without a codeword run
    # every attempt and give the record of the attempt at L, which a single
    # attempt at L after the fallback gives too, so each may also get
    # DEADLINE once the cores fall behind. The two sent candidates of each
    # CORESET have far deadlines and run adaptively. The tight budget
    # leaves part of the search rejected.
    sc.adaptive = True
    sc.start()
    sc.emit("cfg", "irqwait", 0x7FFFFFFF)
    sc.setup()
    sizes = (40, 70)
    count = len(attempt_sizes(1, 8))
    for budget in (48000, 20000):
        sc.comment(f"48 candidates, budget {budget} cycles")
        for coreset in range(4):
            rnti = 0x4000 + coreset
            llrs = noise_llrs(sc, 16 * CCE_LLRS)
            sent = {(0, 8, sizes[0]), (8, 4, sizes[1])}
            for start, level, a in sent:
                _, bits = sc.codeword(DEC_DCI, a, level * CCE_LLRS, rnti=rnti)
                llrs[start * CCE_LLRS:(start + level) * CCE_LLRS] = sc.channel(bits, 3.0, 12.0)
            buffer = sc.alloc(16 * CCE_LLRS)
            sc.mem(buffer, pack_bytes(llrs))
            for start, level in ((0, 8), (8, 8), (0, 4), (4, 4), (8, 4), (12, 4)):
                e = level * CCE_LLRS
                offset = start * CCE_LLRS
                for a in sizes:
                    piece = llrs[offset:offset + e]
                    if (start, level, a) in sent:
                        sc.decode(DEC_DCI, a, e, 8, 1, llrs=piece, in_addr=buffer + offset, rntis=(rnti, 0xFFFF),
                                  first_list=1)
                        continue
                    result = adapt_model(sc, DEC_DCI, piece, a, e, 8, 1, (rnti, 0xFFFF))
                    if int(result["status"]) != ST_CRC_FAIL or int(result["attempt"]) != count:
                        raise RuntimeError(f"candidate at CCE {start}, level {level}, A = {a} passes in the model")
                    job_id, words = sc.decode(DEC_DCI, a, e, 8, 1, llrs=piece, in_addr=buffer + offset,
                                              rntis=(rnti, 0xFFFF), first_list=1, deadline=budget, post=False)
                    sc.emit("alt", job_id, ST_DEADLINE, 0, 0, 0, 0, 0, 0, 0, 0)
                    sc.post(1, words)
        sc.done()
        sc.emit("altsummary")
    sc.finish()


def adapt_random_job(sc, ring=None):
    """Random decode, adaptive most of the time, with random SNR and LLR shift."""
    ring = int(sc.rng.integers(0, 4)) if ring is None else ring
    list_size = int(sc.rng.integers(2, sc.list_max + 1))
    first_list = int(sc.rng.integers(1, list_size)) if sc.rng.random() < 0.75 else 0
    snr_db = float(sc.rng.choice([-2.0, 0.0, 1.0, 3.0, 8.0]))
    shift = int(sc.rng.choice([0, 0, 1, 2]))
    if sc.build == "handset":
        if sc.rng.random() < 0.15:
            return sc.decode(DEC_PBCH, 32, 864, list_size, ring, snr_db=snr_db - 4.0, shift=shift,
                             first_list=first_list)
        a, e = dci_code(sc, int(sc.rng.integers(6, 9)))
        rntis = [int(x) for x in sc.rng.integers(1, 0xFFFF, int(sc.rng.integers(1, 5)))]
        sent = rntis[int(sc.rng.integers(0, len(rntis)))] if sc.rng.random() < 0.8 else 0x1234
        _, llrs = sc.noisy_job(DEC_DCI, a, e, snr_db, rnti=sent)
        return sc.decode(DEC_DCI, a, e, list_size, ring, llrs=llrs, rntis=rntis, shift=shift, first_list=first_list)
    if sc.rng.random() < 0.15:
        a, e = (360, 1088)
    else:
        a, e = uci_code(sc, int(sc.rng.integers(5, 9)))
    return sc.decode(DEC_UCI, a, e, list_size, ring, snr_db=snr_db, shift=shift, first_list=first_list)


def adapt_encode(sc, first_list=None):
    # encode jobs ignore the first list size
    first_list = int(sc.rng.integers(0, 16)) if first_list is None else first_list

    def set_field(words):
        words[0] |= first_list << 28
    return random_encode(sc, before_post=set_field)


def scenario_adapt_mixed(sc):
    sc.adaptive = True
    sc.start(near_wrap=bool(sc.rng.random() < 0.3))
    gaps = [int(x) for x in sc.rng.integers(5, 40, 5)]
    sc.emit("bp", *gaps)
    sc.emit("lat", 0xFFFFFFFF, 1, int(sc.rng.integers(4, 40)))
    sc.emit("cfg", "litebp", int(sc.rng.integers(0, 30)))
    sc.setup(coalesce=int(sc.rng.integers(1, 5)))
    for round_index in range(4):
        for _ in range(int(sc.rng.integers(8, 14))):
            if sc.rng.random() < 0.1:
                adapt_encode(sc)
            else:
                adapt_random_job(sc)
        if round_index % 2:
            sc.done()
    sc.finish()


def adapt_traffic(sc, count):
    for _ in range(count):
        list_size = sc.list_max
        first_list = int(sc.rng.integers(1, 3))
        attempts = len(attempt_sizes(first_list, list_size))
        adapt_job(sc, list_size, first_list, int(sc.rng.integers(1, attempts + 1)))
    adapt_job(sc, sc.list_max, 1, len(attempt_sizes(1, sc.list_max)), ST_CRC_FAIL)
    adapt_encode(sc)


def after_reset(sc, written=None):
    sc.generation = {}
    sc.rd(REG_CTRL, 0 if written is None else written)
    sc.rd(REG_STATUS, 0x10, 0x1F1F)
    sc.rd(REG_ERR_STATUS, 0)
    sc.setup()


def scenario_adapt_reset(sc):
    # Random resets under backpressure first, each followed by an access in
    # the first cycle after release. Timed resets on an idle block follow,
    # placed from a reference job at the end of a failed first attempt,
    # where the 4-cycle restart gap lies, and in the middle of it.
    from gwmodel import decoder
    sc.adaptive = True
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup()
    # A beat event counts from the end of the posts, which the block has
    # barely started on, so a small beat number is always reached.
    events = [EV_NOW, EV_AR, EV_NOW, EV_R, EV_NOW, EV_B, EV_R_INNER, EV_NOW, EV_W_INNER]
    for round_index, event in enumerate(events):
        busy = REG_CNT["BUSY0"] if round_index % 2 else REG_CNT["BUSY1"]
        sc.wr(busy, 0)
        nth = int(sc.rng.integers(1, 5))
        adapt_traffic(sc, 4)
        if event == EV_NOW:
            sc.poll(busy, 0, equal=False)
            sc.wait(int(sc.rng.integers(0, 600)))
        hold = int(sc.rng.integers(1, 8))
        if round_index % 2:
            sc.emit("resetw", event, nth, hold, REG_IRQ_COALESCE, 3)
            sc.rd(REG_IRQ_COALESCE, 3)
            after_reset(sc)
        else:
            sc.reset(event, nth, hold)
            after_reset(sc)
        adapt_traffic(sc, 3)
        sc.done()

    sc.comment("timed resets around the end of a failed first attempt")
    sc.emit("bp", 0, 0, 0, 0, 0)
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.emit("cfg", "irqwait", 0x7FFFFFFF)
    job_type, a, e, rntis = timed_code(sc)
    cycles = decoder.decode_cycles(job_type, a, e, sc.shortcuts, fork=sc.fork)
    worst = attempt_cycles(cycles, len(attempt_sizes(1, sc.list_max)))
    margin = 100
    in_addr = sc.alloc(max(e, 16))
    llrs = adapt_search(sc, job_type, a, e, sc.list_max, 1, 3, ST_OK, rntis, rntis[0] if rntis else 0)
    sc.mem(in_addr, pack_bytes(llrs))
    ref, _ = sc.decode(job_type, a, e, sc.list_max, 0, llrs=llrs, rntis=rntis, in_addr=in_addr)
    settle(sc)
    for offset in (-cycles // 2, -3, -1, 0, 1, 2, 3, 5, cycles // 2):
        job_id, words = sc.decode(job_type, a, e, sc.list_max, 0, llrs=llrs, rntis=rntis, in_addr=in_addr,
                                  post=False, first_list=1)
        sc.emit("postrel", 0, ref, worst - cycles + margin, *words)
        # the first attempt ends about D_w - D + margin cycles before the deadline
        sc.emit("at", job_id, (offset - (worst - cycles) - margin) & 0xFFFFFFFF)
        sc.reset(EV_NOW, 0, int(sc.rng.integers(1, 4)))
        after_reset(sc)
        sc.comment(f"reset {offset} cycles from the end of the first attempt, then the same job again")
        sc.decode(job_type, a, e, sc.list_max, 0, llrs=llrs, rntis=rntis, in_addr=in_addr, first_list=1)
        settle(sc)
    sc.finish()


def scenario_adapt_invalid(sc):
    adapt_start(sc)
    job_type, a, e = adapt_code(sc)
    rntis = (0x5A5A,) if job_type == DEC_DCI else ()
    cases = [(1, 1), (2, 2), (4, 4), (8, 8), (2, 3), (4, 5), (1, 15), (8, 9), (8, 12), (8, 15)]
    if sc.list_max >= 16:
        cases += [(15, 15), (12, 13), (9, 9)]
    rejected = 0
    for list_size, first_list in cases:
        if gwparams.fields_ok(job_type, a, e, list_size, len(rntis) or 1, sc.build, first_list=first_list):
            raise RuntimeError(f"model accepts L_1 = {first_list} with L = {list_size}")
        sc.comment(f"L = {list_size}, L_1 = {first_list}: INVALID")
        sc.decode(job_type, a, e, list_size, rejected % 4, rntis=rntis, status=ST_INVALID, first_list=first_list)
        rejected += 1
    if sc.list_max >= 16:
        sc.comment("list field 0 stands for L = 16, so L_1 = 15 is legal")
        adapt_job(sc, 16, 15, 1)
        adapt_job(sc, 16, 15, 2, ST_CRC_FAIL)
    else:
        sc.comment("list field 0 is INVALID whatever the first list size")
        for first_list in (0, 1, 15):
            sc.decode(job_type, a, e, 0, 1, rntis=rntis, status=ST_INVALID, first_list=first_list)
            rejected += 1
    sc.comment("the largest legal first list size, L - 1")
    adapt_job(sc, 8, 7, 1)
    adapt_job(sc, 8, 7, 2, ST_CRC_FAIL)
    sc.comment("encode jobs ignore the field")
    for first_list in (1, 15, 8):
        adapt_encode(sc, first_list)
    sc.done()
    sc.rd(REG_CNT["REJECT"], rejected)
    sc.finish()



# ----------------------------------------------------------------------------
# Core placement
# ----------------------------------------------------------------------------

def scenario_place_burst(sc):
    # Jobs posted back to back on an idle block go to different cores, so
    # the second starts within a few hundred cycles of the first.
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup()
    job_type = DEC_DCI if sc.build == "handset" else DEC_UCI
    codes = [(140, 864), (60, 400)] if sc.build == "handset" else [(501, 1024), (450, 1000), (100, 400)]
    for first_code in codes:
        for second_code in codes:
            rntis = (0x2222,) if job_type == DEC_DCI else ()
            sc.comment(f"A, E = {first_code} then {second_code}, posted back to back")
            first = sc.decode(job_type, *first_code, 8, 0, rntis=rntis, snr_db=10.0)[0]
            second = sc.decode(job_type, *second_code, 8, 0, rntis=rntis, snr_db=10.0)[0]
            settle(sc)
            sc.emit("core", first, second, 0)
            sc.emit("startgap", first, second, 2, -300, 300)
    sc.finish()


# ----------------------------------------------------------------------------
# Path-lane clock gating
# ----------------------------------------------------------------------------

def gate_codes(sc):
    """Longest decode code of the build, with many forks, and a shorter one."""
    if sc.build == "handset":
        return (DEC_DCI, 140, 864), (DEC_DCI, 60, 400)
    return (DEC_UCI, 501, 1024), (DEC_UCI, 100, 400)


def gate_llrs(sc, code, snr_db=None):
    """Noisy codeword, or pure noise when no SNR is given, with the RNTI list of a DCI job."""
    job_type, a, e = code
    rntis = (int(sc.rng.integers(1, 0xFFF0)),) if job_type == DEC_DCI else ()
    if snr_db is None:
        return noise_llrs(sc, e), rntis
    _, llrs = sc.noisy_job(job_type, a, e, snr_db, rnti=rntis[0] if rntis else 0)
    return llrs, rntis


def place_llrs(sc, llrs):
    addr = sc.alloc(max(len(llrs), 16))
    sc.mem(addr, pack_bytes(llrs))
    return addr


def final_slots(sc, code, llrs, list_size, rntis=()):
    """Metrics and infinite flags of the model's slots after the last node of segment 1."""
    from gwmodel import construct, decoder, scl
    job_type, a, e = code
    params, pieces = decoder.segment_llrs(job_type, np.asarray(llrs, dtype=np.int8), a, e)
    built = construct.build(job_type, a, e, tuple(bool(flag) for flag in sc.shortcuts), construct.LANES, sc.fork)
    _, state = scl.decode_segment(built, decoder.recover_segment(params, pieces[0]), list_size, tuple(rntis))
    return state.pm, state.inf


def gate_first(sc, code, llrs, rntis, list_size, in_addr, ring=0):
    # the slots that the next job leaves idle must hold finite metrics
    pm, inf = final_slots(sc, code, llrs, list_size, rntis)
    if inf.any() or not pm[1:].any():
        raise RuntimeError(f"type {code[0]} A={code[1]} E={code[2]} at L = {list_size} leaves infinite or "
                           f"zero metrics in its slots")
    return sc.decode(*code, list_size, ring, llrs=llrs, rntis=rntis, in_addr=in_addr)[0]


def gate_second_llrs(sc, code, list_size, first_list, attempt=None):
    """LLRs for the second job of a pair: noise failing CRC at L = 2, a later adaptive pass, or a codeword."""
    job_type, a, e = code
    if first_list:
        count = len(attempt_sizes(first_list, list_size))
        rntis, sent = ((), 0) if job_type != DEC_DCI else ((int(sc.rng.integers(1, 0xFFF0)),), None)
        status = ST_CRC_FAIL if attempt is None else ST_OK
        if rntis:
            sent = rntis[0] if status == ST_OK else rntis[0] ^ 0x0101
        llrs = adapt_search(sc, job_type, a, e, list_size, first_list, count if attempt is None else attempt,
                            status, rntis, sent)
        return llrs, rntis
    if list_size == 2:
        for _ in range(100):
            llrs, rntis = gate_llrs(sc, code)
            if expect_model(sc, job_type, llrs, a, e, list_size, rntis, ST_CRC_FAIL):
                return llrs, rntis
        raise RuntimeError(f"noise passes CRC at L = 2 for type {job_type}")
    return gate_llrs(sc, code, float(sc.rng.uniform(1.0, 4.0)))


def gate_pair_kinds(sc):
    """(first L, second L, second L_1, attempt that ends the second job, None for every attempt failing)."""
    kinds = [(8, 1, 0, None), (8, 2, 0, None), (8, 8, 1, 2), (8, 8, 1, None)]
    if sc.list_max >= 16:
        kinds += [(16, 1, 0, None), (16, 2, 0, None), (16, 16, 1, 3)]
    return kinds


def gate_pairs_idle(sc, kinds):
    # One job at a time on an idle block goes to core 0, so each second job
    # follows its first on the same core after a turnaround.
    long_code, short_code = gate_codes(sc)
    for first_size, second_size, first_list, attempt in kinds:
        sc.comment(f"core 0: L = {first_size}, then L = {second_size}"
                   + (f" from L_1 = {first_list}" if first_list else "") + " on a shorter code")
        llrs, rntis = gate_llrs(sc, long_code, float(sc.rng.uniform(0.0, 2.0)))
        first = gate_first(sc, long_code, llrs, rntis, first_size, place_llrs(sc, llrs))
        settle(sc)
        llrs, rntis = gate_second_llrs(sc, short_code, second_size, first_list, attempt)
        second = sc.decode(*short_code, second_size, 0, llrs=llrs, rntis=rntis, first_list=first_list)[0]
        settle(sc)
        sc.emit("oncore", first, 0)
        sc.emit("oncore", second, 0)


def gate_pairs_shared(sc, kinds):
    # Two pairs posted together, each pair on its own LLRs. The second job of
    # a pair joins the recovered half of the first, so it runs on the same
    # core and starts 4 cycles after the first job's finish, while the other
    # pair runs on the other core.
    long_code, _ = gate_codes(sc)
    for first_size, second_size, first_list, attempt in kinds:
        pairs = []
        for _ in range(2):
            llrs, rntis = gate_second_llrs(sc, long_code, first_size if first_list else second_size, first_list,
                                           attempt)
            in_addr = place_llrs(sc, llrs)
            pairs.append((llrs, rntis, in_addr))
        sc.comment(f"both cores: L = {first_size}, then L = {second_size}"
                   + (f" from L_1 = {first_list}" if first_list else "") + " on the same LLRs")
        ids = []
        for llrs, rntis, in_addr in pairs:
            first = gate_first(sc, long_code, llrs, rntis, first_size, in_addr)
            second = sc.decode(*long_code, second_size, 0, llrs=llrs, rntis=rntis, in_addr=in_addr,
                               first_list=first_list)[0]
            ids.append((first, second))
        settle(sc)
        for first, second in ids:
            sc.emit("core", first, second, 1)
            sc.emit("startgap", first, second, 0, ATTEMPT_GAP, ATTEMPT_GAP)
        sc.emit("core", ids[0][0], ids[1][0], 0)


def scenario_gate_pairs(sc):
    sc.adaptive = True
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 1, 12)
    sc.setup()
    kinds = gate_pair_kinds(sc)
    gate_pairs_idle(sc, kinds)
    gate_pairs_shared(sc, kinds)
    sc.comment("SPC on")
    sc.shortcuts = SPC_ON
    sc.wr(REG_CTRL, sc.ctrl_value())
    gate_pairs_shared(sc, kinds[:2])
    sc.finish()


def ctrl_write(sc, clock_on, strobe=0xF):
    """Set CTRL bit 5 with the given byte strobes, the other fields unchanged, and read CTRL back."""
    data = sc.ctrl_value() & ~CTRL_CLK_ON | (CTRL_CLK_ON if clock_on else 0)
    # bit 5 sits in byte lane 0, so it keeps its value when that lane is not strobed
    if strobe & 1:
        sc.clock_on = clock_on
    sc.wr(REG_CTRL, data, strb=strobe)
    sc.rd(REG_CTRL, sc.ctrl_value())


def gate_random_long(sc, ring=None):
    """Longest code of the build at a random list size, adaptive half of the time."""
    long_code, _ = gate_codes(sc)
    list_size = sc.random_list()
    first_list = int(sc.rng.integers(1, list_size)) if list_size > 1 and sc.rng.random() < 0.5 else 0
    snr_db = float(sc.rng.choice([0.0, 1.0, 2.0, 6.0]))
    llrs, rntis = gate_llrs(sc, long_code, snr_db if sc.rng.random() < 0.8 else None)
    ring = int(sc.rng.integers(0, 4)) if ring is None else ring
    return sc.decode(*long_code, list_size, ring, llrs=llrs, rntis=rntis, first_list=first_list)[0]


def replay_mix(sc):
    long_code, _ = gate_codes(sc)
    sc.comment("pairs on the same LLRs and random jobs posted together")
    for second_size, first_list, snr_db in ((1, 0, 1.0), (2, 0, None), (sc.list_max, 1, None)):
        llrs, rntis = gate_llrs(sc, long_code, snr_db)
        in_addr = place_llrs(sc, llrs)
        sc.decode(*long_code, sc.list_max, 0, llrs=llrs, rntis=rntis, in_addr=in_addr)
        sc.decode(*long_code, second_size, 0, llrs=llrs, rntis=rntis, in_addr=in_addr, first_list=first_list)
    for _ in range(4):
        adapt_random_job(sc)
    random_encode(sc)
    sc.done()

    sc.comment("random jobs a few hundred cycles apart")
    for _ in range(6):
        if sc.rng.random() < 0.3:
            gate_random_long(sc)
        else:
            adapt_random_job(sc)
        sc.wait(int(sc.rng.integers(0, 400)))
    random_encode(sc)
    settle(sc)


def scenario_gate_replay(sc):
    # The mix runs once per pass after a reset, with the same timer start,
    # testbench seed, addresses and model draws, so only the job ids and
    # CTRL bit 5 differ between passes. Every pass is checked against the
    # model, and the later passes must repeat the records and completion
    # cycles of the first.
    sc.adaptive = True
    sc.start()
    timer = int(sc.rng.integers(0, 1 << 32))
    mix_seed = int(sc.rng.integers(1, 1 << 31))
    tb_seed = int(sc.rng.integers(1, 1 << 31))
    gaps = [int(x) for x in sc.rng.integers(0, 20, 5)]
    latency = int(sc.rng.integers(4, 24))
    lite_gaps = int(sc.rng.integers(0, 20))
    base = sc.next_addr
    runs = []
    for clock_on in (False, True, False):
        # the memory and register port settings outlast a reset, so each pass sets them before it
        sc.emit("bp", *gaps)
        sc.emit("lat", 0xFFFFFFFF, 1, latency)
        sc.emit("cfg", "litebp", lite_gaps)
        sc.reset(EV_NOW, 0, 3)
        sc.emit("cfg", "timer", timer, 48000)
        sc.emit("cfg", "seed", tb_seed)
        sc.rng = np.random.default_rng(mix_seed)
        sc.next_addr = base
        sc.clock_on = clock_on
        sc.comment(f"pass {len(runs) + 1}, CTRL bit 5 {'set' if clock_on else 'clear'}")
        sc.rd(REG_CTRL, 0)
        sc.setup(shortcuts=SPC_ON)
        sc.rd(REG_CTRL, sc.ctrl_value())
        first_job = sc.next_job
        first_status = len(sc.statuses)
        replay_mix(sc)
        runs.append(range(first_job, sc.next_job))

        statuses = sc.statuses[first_status:]
        sc.rd(REG_CNT["DONE"], sum(status in (ST_OK, ST_CRC_FAIL) for status in statuses))
        sc.rd(REG_CNT["CRC_FAIL"], statuses.count(ST_CRC_FAIL))
        sc.rd(REG_CNT["MISS"], 0)
        for index, name in enumerate(("BUSY0", "BUSY1", "SLOT", "REJECT", "DEADLINE")):
            sc.emit("rdsame" if len(runs) > 1 else "rdsave", index, REG_CNT[name])
    for run in runs[1:]:
        if len(run) != len(runs[0]):
            raise RuntimeError("passes of the replay differ in their job count")
        for first, second in zip(runs[0], run):
            sc.emit("same", first, second)
    sc.finish()


def scenario_gate_ctrl(sc):
    sc.adaptive = True
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.emit("cfg", "litebp", 10)
    sc.setup()
    sc.rd(REG_CTRL, sc.ctrl_value())
    long_code, short_code = gate_codes(sc)

    sc.comment("bit 5 written between jobs, each pair on core 0")
    for clock_on, strobe in ((True, 0xF), (False, 0x1), (True, 0x1), (True, 0xF), (False, 0xF)):
        ctrl_write(sc, clock_on, strobe)
        llrs, rntis = gate_llrs(sc, long_code, float(sc.rng.uniform(0.0, 2.0)))
        first = gate_first(sc, long_code, llrs, rntis, sc.list_max, place_llrs(sc, llrs))
        settle(sc)
        llrs, rntis = gate_second_llrs(sc, short_code, 2, 0)
        second = sc.decode(*short_code, 2, 0, llrs=llrs, rntis=rntis)[0]
        settle(sc)
        sc.emit("oncore", first, 0)
        sc.emit("oncore", second, 0)

    sc.comment("bit 5 toggled while decodes run on both cores")
    for _ in range(6):
        sc.wr(REG_CNT["BUSY0"], 0)
        sc.wr(REG_CNT["BUSY1"], 0)
        for _ in range(4):
            gate_random_long(sc)
        for _ in range(4):
            adapt_random_job(sc)
        sc.poll(REG_CNT["BUSY0"], 0, equal=False)
        sc.poll(REG_CNT["BUSY1"], 0, equal=False)
        for index in range(12):
            sc.wait(int(sc.rng.integers(0, 120)))
            ctrl_write(sc, not sc.clock_on, int(sc.rng.choice([0xF, 0x1, 0x3, 0x2, 0xE])))
            if index == 5:
                sc.rd(REG_STATUS, 0, 0x10)
        sc.done()
    sc.finish()


def scenario_gate_reset(sc):
    # Core 0 runs a long decode at the build's list size when the reset comes.
    # The first job after the reset is a small list on noise, placed on core
    # 0, whose slots were left in mid-decode.
    from gwmodel import decoder
    sc.adaptive = True
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup()
    long_code, _ = gate_codes(sc)
    cycles = decoder.decode_cycles(*long_code, sc.shortcuts, fork=sc.fork)
    events = [EV_NOW, EV_R, EV_NOW, EV_B, EV_NOW, EV_R_INNER, EV_NOW, EV_W_INNER, EV_NOW]
    for round_index, event in enumerate(events):
        forced = round_index % 4 == 3
        if sc.clock_on != forced:
            ctrl_write(sc, forced)
        sc.wr(REG_CNT["BUSY0"], 0)
        llrs, rntis = gate_llrs(sc, long_code, float(sc.rng.uniform(0.0, 2.0)))
        gate_first(sc, long_code, llrs, rntis, sc.list_max, place_llrs(sc, llrs))
        sc.poll(REG_CNT["BUSY0"], 0, equal=False)
        # posted once core 0 decodes, so that their reads and writes give the beat events
        for _ in range(3):
            adapt_random_job(sc)
        if event == EV_NOW:
            sc.wait(int(sc.rng.integers(0, cycles * 3 // 4)))
        nth = int(sc.rng.integers(1, 5))
        hold = int(sc.rng.integers(1, 8))
        if round_index % 2:
            # first write after release: shortcut enables, bit 5 in every other such round, block disabled
            written = sc.ctrl_value() & 0x1E | (CTRL_CLK_ON if round_index % 4 == 1 else 0)
            sc.emit("resetw", event, nth, hold, REG_CTRL, written)
            sc.generation = {}
            sc.rd(REG_CTRL, written)
            sc.clock_on = bool(written & CTRL_CLK_ON)
        else:
            sc.reset(event, nth, hold)
            sc.rd(REG_CTRL, 0)
            sc.clock_on = False
        sc.rd(REG_STATUS, 0x10, 0x1F1F)
        sc.rd(REG_ERR_STATUS, 0)
        sc.setup()
        sc.rd(REG_CTRL, sc.ctrl_value())

        sc.comment("L = 2 on noise on core 0, then a pair on the same LLRs and random jobs")
        llrs, rntis = gate_second_llrs(sc, long_code, 2, 0)
        job_id = sc.decode(*long_code, 2, 0, llrs=llrs, rntis=rntis)[0]
        settle(sc)
        sc.emit("oncore", job_id, 0)
        llrs, rntis = gate_llrs(sc, long_code, float(sc.rng.uniform(0.0, 2.0)))
        in_addr = place_llrs(sc, llrs)
        first = gate_first(sc, long_code, llrs, rntis, sc.list_max, in_addr)
        second = sc.decode(*long_code, 1, 0, llrs=llrs, rntis=rntis, in_addr=in_addr)[0]
        for _ in range(2):
            adapt_random_job(sc)
        sc.done()
        sc.emit("core", first, second, 1)
    sc.finish()


# ----------------------------------------------------------------------------
# DCI encode at the largest E
# ----------------------------------------------------------------------------

def dci_encode_cycles(a, e, n_log2):
    # compute time of the interface specification, section 3.8
    return 3 + 1 + a // 32 + a % 32 + 24 + 21 + max(1, (1 << n_log2) // 64) + 1 + max(1, n_log2 - 5) + 1 + -(-e // 64)


def repeated_dci(sc, payload, e, rnti):
    from gwmodel import encoder
    a = len(payload)
    code = gwparams.code_params(ENC_DCI, a, e)
    if code["n_log2"] != 9 or code["rm_mode"] != RM_REPEAT:
        raise RuntimeError(f"DCI A={a} E={e} is not N = 512 with repetition")
    if not gwparams.fields_ok(ENC_DCI, a, e, build=sc.build):
        raise RuntimeError(f"DCI A={a} E={e} is not a legal encode of the {sc.build} build")
    bits = check_against_py3gpp(sc, ENC_DCI, payload, e, rnti)

    # y from py3gpp at E = N = 512, where rate matching is the sub-block interleaver alone
    word = py3gpp_downlink(ENC_DCI, payload, 512, rnti)
    if len(word) != 512 or len(bits) != e:
        raise RuntimeError(f"py3gpp gave {len(word)} and {len(bits)} bits for E = 512 and E = {e}")
    if not np.array_equal(bits, word[np.arange(e) % 512]):
        raise RuntimeError(f"py3gpp output for E={e} is not e_k = y_(k mod 512)")
    model_cycles = encoder.enc_cycles(ENC_DCI, a, e)
    if model_cycles != dci_encode_cycles(a, e, 9):
        raise RuntimeError(f"model encoder time {model_cycles} for E={e} differs from the specification")
    return bits


def scenario_enc_dci_e8192(sc):
    if ENC_DCI not in sc.cfg["enc"]:
        raise RuntimeError(f"the {sc.build} build does not encode DCI")
    sc.start()
    sc.track_ids = True
    sc.setup(ring_sizes=(64,), rings=0x1)
    a = 12
    rnti = int(sc.rng.integers(1, 0x10000))
    first = sc.rng.integers(0, 2, a)
    second = first
    while np.array_equal(second, first):
        second = sc.rng.integers(0, 2, a)
    third = sc.rng.integers(0, 2, a)

    sc.comment("E = 8192, the largest E, then E = 8191 with another payload")
    for payload, e in ((first, 8192), (second, 8191)):
        bits = repeated_dci(sc, payload, e, rnti)
        sc.encode(ENC_DCI, a, e, 0, rnti=rnti, payload=payload, bits=bits)

    sc.comment("middle E")
    rnti = int(sc.rng.integers(1, 0x10000))
    bits = repeated_dci(sc, third, 1000, rnti)
    sc.encode(ENC_DCI, a, 1000, 0, rnti=rnti, payload=third, bits=bits)
    sc.done()
    sc.emit("quiet", 20000)
    sc.finish()


# ----------------------------------------------------------------------------
# Arms refused for their TAG_LEN
# ----------------------------------------------------------------------------

def clear_errors(sc, bits):
    sc.wr(REG_ERR_STATUS, bits)
    sc.rd(REG_ERR_STATUS, 0)
    sc.wr(REG_IRQ_STATUS, 0x2)
    sc.rd(REG_IRQ_STATUS, 0, 0x3)
    sc.wait(2)
    sc.emit("irq", 0)


def expect_error(sc, bit, tag):
    # ERR_TAG must change for its read to show this error
    if tag == getattr(sc, "error_tag", 0):
        raise RuntimeError(f"ERR_TAG would already read tag {tag}")
    sc.error_tag = tag
    sc.poll(REG_ERR_STATUS, bit, bit, timeout=400)
    sc.rd(REG_ERR_STATUS, bit)
    sc.rd(REG_ERR_TAG, tag)
    sc.rd(REG_IRQ_STATUS, 0x2, 0x3)
    sc.emit("irq", 1)


def dropped_segment(sc, tag, segment_id):
    # The intake's ID has no address window here, so any write burst fails.
    llrs = sc.rng.integers(-128, 128, 16).astype(np.int8)
    sc.stream(segment_id, tag, llrs, gap=0)
    sc.generation[tag] = 0
    sc.emit("swait", 20000)
    expect_error(sc, ERR_TAG_LEN, tag)
    sc.comment("unarmed, generation 0, in error")
    sc.rd(tag_reg(tag, TAG_STATE), 0x400)
    sc.emit("quiet", 20000)
    clear_errors(sc, ERR_TAG_LEN)


def refused_arm_round(sc, tag, length, other, segment_id):
    buffer = sc.alloc(64)
    contents = sc.rng.integers(-128, 128, 64).astype(np.int8)
    sc.mem(buffer, pack_bytes(contents))
    sc.comment(f"tag {tag}: arm with TAG_LEN {length}")
    sc.wr(tag_reg(tag, TAG_ADDR), buffer)
    sc.wr(tag_reg(tag, TAG_LEN), length)
    sc.wr(tag_reg(tag, TAG_CFG), 1 << 31)
    expect_error(sc, ERR_TAG_REARM, tag)
    sc.rd(tag_reg(tag, TAG_STATE), 0)
    sc.rd(tag_reg(tag, TAG_CFG), 0)
    clear_errors(sc, ERR_TAG_REARM)
    sc.wait(6)
    sc.rd(tag_reg(tag, TAG_STATE), 0)

    sc.comment(f"tag {other}: ERR_TAG moved off tag {tag}")
    dropped_segment(sc, other, segment_id)
    sc.comment(f"tag {tag}: two-beat segment dropped")
    dropped_segment(sc, tag, segment_id + 1)
    sc.emit("memchk", buffer, len(contents) // 4, *pack_bytes(contents))


def taken_arm(sc, tag, length):
    buffer = sc.arm(tag, length)
    sc.poll(tag_reg(tag, TAG_STATE), 0x100, 0x1F07FF, timeout=400)
    sc.rd(REG_ERR_STATUS, 0)
    return buffer


def scenario_arm_tag_len(sc):
    sc.start()
    sc.track_ids = True
    sc.setup()
    sc.emit("cpause", 1)
    tags = [int(tag) for tag in sc.rng.permutation(16)[:7]]

    # ERR_TAG resets to 0, so tag 0 cannot give the first error
    if tags[0] == 0:
        tags[0], tags[1] = tags[1], tags[0]

    sc.comment(f"tag {tags[0]}: segment on a tag never armed")
    dropped_segment(sc, tags[0], 1)

    for segment_id, (tag, length) in zip((2, 4, 6), zip(tags[1:4], (0, 8193, 16383))):
        refused_arm_round(sc, tag, length, tags[0], segment_id)

    sc.comment("arms at both ends of the TAG_LEN range are taken")
    for tag, length in zip(tags[4:6], (1, 8192)):
        taken_arm(sc, tag, length)
    written = tags[6]
    buffer = taken_arm(sc, written, 16)
    sc.comment(f"tag {written}: a segment of TAG_LEN is written")
    llrs = sc.rng.integers(-128, 128, 16).astype(np.int8)
    sc.stream(8, written, llrs, gap=0)
    sc.emit("swait", 20000)
    sc.poll(tag_reg(written, TAG_STATE), 0x101, 0x1F07FF, timeout=2000)
    sc.emit("quiet", 20000)
    expect_buffer(sc, buffer, llrs)
    sc.rd(REG_ERR_STATUS, 0)
    sc.rd(REG_IRQ_STATUS, 0, 0x2)
    sc.emit("irq", 0)
    sc.emit("cpause", 0)
    sc.finish(err_allow=ERR_TAG_LEN | ERR_TAG_REARM)


SCENARIOS = {
    "registers":             scenario_registers,
    "decode_full":           lambda sc: scenario_decode(sc, (False, False, False)),
    "decode_shortcuts":      lambda sc: scenario_decode(sc, (True, True, True)),
    "decode_spc":            lambda sc: scenario_decode(sc, (True, True, True, True)),
    "spc_dci":               scenario_spc_dci,
    "py3gpp":                scenario_py3gpp,
    "uci":                   scenario_uci,
    "n1024":                 scenario_n1024,
    "backpressure":          scenario_backpressure,
    "ring_wrap":             scenario_ring_wrap,
    "priorities":            scenario_priorities,
    "pool_full":             scenario_pool_full,
    "cpl_full":              scenario_cpl_full,
    "desc_slverr":           scenario_desc_slverr,
    "invalid":               scenario_invalid,
    "mem_errors":            scenario_mem_errors,
    "deadline_admit":        scenario_deadline_admit,
    "deadline_unreachable":  scenario_deadline_unreachable,
    "reset":                 scenario_reset,
    "dr2":                   scenario_dr2,
    "dr3_combine":           scenario_dr3_combine,
    "dr3_stale":             scenario_dr3_stale,
    "dr3_rearm":             scenario_dr3_rearm,
    "dr4":                   scenario_dr4,
    "dr6_pool":              scenario_dr6_pool,
    "dr6_expiry":            scenario_dr6_expiry,
    "dr7":                   scenario_dr7,
    "dr8":                   scenario_dr8,
    "dr9":                   scenario_dr9,
    "sr1":                   scenario_sr1,
    "sr2":                   scenario_sr2,
    "sr3":                   scenario_sr3,
    "sr4":                   scenario_sr4,
    "sr5":                   scenario_sr5,
    "intake_settle":         scenario_intake_settle,
    "orphan_half":           scenario_orphan_half,
    "rearm_next_cycle":      scenario_rearm_next_cycle,
    "first_arm":             scenario_first_arm,
    "cover_rate_match":      scenario_cover_rate_match,
    "cover_crc_rnti":        scenario_cover_crc_rnti,
    "cover_mem_errors":      scenario_cover_mem_errors,
    "cover_reset":           scenario_cover_reset,
    "cover_pool":            scenario_cover_pool,
    "arbiter_all":           scenario_arbiter_all,
    "cpl_full_mixed":        scenario_cpl_full_mixed,
    "stream_two_tags":       scenario_stream_two_tags,
    "stream_arm_next_cycle": scenario_stream_arm_next_cycle,
    "stream_reader_race":    scenario_stream_reader_race,
    "spc_ctrl_switch":       scenario_spc_ctrl_switch,
    "spc_ctrl_storm":        scenario_spc_ctrl_storm,
    "spc_features":          scenario_spc_features,
    "spc_deadline":          scenario_spc_deadline,
    "spc_reset":             scenario_spc_reset,
    "spc_random":            scenario_spc_random,
    "reset_clock_stopped":   scenario_reset_clock_stopped,
    "list_sweep":            scenario_list_sweep,
    "list_ties":             scenario_list_ties,
    "list_discriminate":     scenario_list_discriminate,
    "list_field":            scenario_list_field,
    "adapt_first":           scenario_adapt_first,
    "adapt_later":           scenario_adapt_later,
    "adapt_fail":            scenario_adapt_fail,
    "adapt_dci":             scenario_adapt_dci,
    "adapt_pbch":            scenario_adapt_pbch,
    "adapt_segmented":       scenario_adapt_segmented,
    "adapt_deadline":        scenario_adapt_deadline,
    "adapt_early_admit":     scenario_adapt_early_admit,
    "adapt_hold":            scenario_adapt_hold,
    "adapt_pdcch48":         scenario_adapt_pdcch48,
    "place_burst":           scenario_place_burst,
    "adapt_mixed":           scenario_adapt_mixed,
    "adapt_reset":           scenario_adapt_reset,
    "adapt_invalid":         scenario_adapt_invalid,
    "gate_pairs":            scenario_gate_pairs,
    "gate_replay":           scenario_gate_replay,
    "gate_ctrl":             scenario_gate_ctrl,
    "gate_reset":            scenario_gate_reset,
    "enc_dci_e8192":         scenario_enc_dci_e8192,
    "arm_tag_len":           scenario_arm_tag_len,
}


# scenarios of the three-core build, in their own files
for extra in ("gen_place", "gen_core3", "gen_known"):
    importlib.import_module(extra).register(sys.modules[__name__])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--build", choices=sorted(BUILDS), default="handset")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--spc", action="store_true")
    parser.add_argument("--list", type=int, default=None, help="list size of the jobs that take one")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    if opts.list is not None and not 1 <= opts.list <= gwparams.BUILDS[opts.build]["list_max"]:
        parser.error(f"list size {opts.list} is outside the {opts.build} build")
    sc = Scenario(opts.build, opts.seed, opts.spc, opts.list)
    SCENARIOS[opts.scenario](sc)
    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    sc.write(out / "scenario.txt")
    print(f"{opts.scenario}: {len(sc.lines)} lines, {sc.next_job - 1} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
