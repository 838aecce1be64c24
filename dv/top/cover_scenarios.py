#!/usr/bin/env python3
# ============================================================================
# cover_scenarios.py : top-level scenarios for coverage holes
# ============================================================================

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_scenarios as gs  # noqa: E402

PAGE = 4096


def next_page(sc):
    return (sc.next_addr + PAGE - 1) // PAGE * PAGE + PAGE


def place(sc, addresses):
    """Give the next allocations fixed addresses, None keeps the normal one."""
    original = sc.alloc
    queue = list(addresses)

    def alloc(size, align=64):
        if not queue:
            sc.alloc = original
            return original(size, align)
        addr = queue.pop(0)
        if not queue:
            sc.alloc = original
        if addr is None:
            return original(size, align)
        sc.next_addr = max(sc.next_addr, addr + size)
        return addr

    sc.alloc = alloc


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

def scenario_page_bursts(sc):
    sc.start()
    sc.setup()
    handset = sc.build == "handset"

    # encoder payload one beat below a 4 KB page
    enc_type, a, e = (gs.ENC_UCI, 600, 1400) if handset else (gs.ENC_DCI, 140, 1728)
    page = next_page(sc)
    sc.comment("payload read that crosses a 4 KB page")
    place(sc, [page - 16])
    sc.encode(enc_type, a, e, 0)

    # coded bits two beats below a page, error on the first burst
    page = next_page(sc)
    sc.comment("coded-bit write split at a page, error on its first burst")
    place(sc, [None, page - 32])
    sc.emit("lat", gs.ID_ENC, 2, 2)
    sc.emit("bp", 0, 70, 0, 0, 0)
    sc.encode(enc_type, a, e, 0, status=gs.ST_MEM_ERR,
              before_post=lambda words: sc.emit("inject", 1, gs.ID_ENC, 1, words[6], words[6] + 16, gs.SLVERR))
    sc.done()
    sc.emit("bp", 0, 0, 0, 0, 0)
    sc.emit("lat", gs.ID_ENC, 2, 24)
    sc.rd(gs.REG_ERR_STATUS, gs.ERR_ENC_MEM, gs.ERR_ENC_MEM)

    # accumulate reads of a tag buffer three beats below a page
    tag = 6
    job_type, a, e, rntis = gs.tag_job(sc)
    page = next_page(sc)
    buffer = sc.arm(tag, e, accumulate=True, addr=page - 48)
    sc.next_addr = max(sc.next_addr, buffer + e)
    sc.emit("zero", buffer, e)
    first = gs.tag_segment(sc, job_type, a, e, rntis)
    second = gs.tag_segment(sc, job_type, a, e, rntis)
    sc.comment("accumulated segments whose reads cross a 4 KB page")
    sc.stream(1, tag, first)
    sc.emit("swait", 50000)
    sc.stream(2, tag, second)
    sc.emit("swait", 50000)
    sc.poll(gs.tag_reg(tag, gs.TAG_STATE), 2, 0x2FF)
    sc.decode(job_type, a, e, 8, 1, llrs=gs.accumulate(first, second), tag=tag, gen=2, in_addr=buffer,
              rntis=rntis)
    sc.done()
    sc.finish(err_allow=gs.ERR_ENC_MEM)


def scenario_tag_cfg_strobes(sc):
    sc.start()
    sc.setup()
    tag = 5
    cfg = gs.tag_reg(tag, gs.TAG_CFG)
    state = gs.tag_reg(tag, gs.TAG_STATE)
    job_type, a, e, rntis = gs.tag_job(sc)
    buffer = sc.alloc(8192 + 64)
    sc.tag_addr[tag] = buffer
    sc.wr(gs.tag_reg(tag, gs.TAG_ADDR), buffer)
    sc.wr(gs.tag_reg(tag, gs.TAG_LEN), e)

    sc.comment("bit 0 written alone, no arm")
    sc.wr(cfg, 1)
    sc.rd(cfg, 1)
    sc.rd(state, 0, 0x100)
    sc.comment("lane 3 alone arms and keeps bit 0")
    sc.wr(cfg, 0x8000_0000, strb=0x8)
    sc.rd(cfg, 1)
    sc.rd(state, 0x100, 0x100)
    sc.comment("lanes 1 to 3 without bit 31 change nothing")
    sc.wr(cfg, 0x7FFF_FF00, strb=0xE)
    sc.rd(cfg, 1)
    sc.comment("lane 0 clears bit 0")
    sc.wr(cfg, 0, strb=0x1)
    sc.rd(cfg, 0)
    sc.rd(state, 0x100, 0x100)

    sc.comment("the armed tag takes a segment onto a zeroed buffer, so either mode gives the segment")
    sc.emit("zero", buffer, e)
    llrs = gs.tag_segment(sc, job_type, a, e, rntis)
    sc.stream(1, tag, llrs)
    sc.emit("swait", 50000)
    sc.poll(state, 1, 0x2FF)
    sc.decode(job_type, a, e, 4, 0, llrs=llrs, tag=tag, gen=1, in_addr=buffer, rntis=rntis)
    sc.done()
    sc.finish()


def scenario_ring_off_full_slot(sc):
    sc.start()
    sc.setup()
    job_type, a, e, rntis = gs.tag_job(sc)
    tag = 4
    buffer = sc.arm(tag, e)
    llrs = gs.tag_segment(sc, job_type, a, e, rntis)

    def waiting_job(ring, list_size):
        sc.decode(job_type, a, e, list_size, ring, llrs=llrs, tag=tag, gen=1, in_addr=buffer, rntis=rntis)

    sc.comment("fifteen jobs wait on the tag, one shared pool entry is left")
    for ring, count in ((0, 9), (1, 2), (2, 2), (3, 2)):
        for _ in range(count):
            waiting_job(ring, sc.random_list())
    sc.poll(gs.REG_POOL, 15, 0x1F)

    # Both fetches start while the entry is free. Ring 2 is handed over
    # first, so the entry of ring 3 then waits in a full slot.
    sc.comment("rings 2 and 3 fetch one more entry each over a slow descriptor read")
    sc.emit("lat", gs.ID_DESC, 400, 400)
    waiting_job(2, 8)
    waiting_job(3, 8)
    sc.wait(1500)
    sc.rd(gs.REG_POOL, 16, 0x1F)
    sc.rd(gs.ring_reg(2, gs.RING_CONS), 3)
    sc.rd(gs.ring_reg(3, gs.RING_CONS), 2)
    sc.emit("lat", gs.ID_DESC, 2, 24)

    sc.comment("clearing ring 3 discards the waiting entry, fetching restarts at RING_CONS")
    sc.wr(gs.REG_CTRL, sc.ctrl_value(rings=0x7))
    sc.wait(200)
    sc.rd(gs.ring_reg(3, gs.RING_CONS), 2)
    sc.wr(gs.REG_CTRL, sc.ctrl_value())
    sc.wait(2000)
    sc.rd(gs.REG_POOL, 16, 0x1F)
    sc.rd(gs.ring_reg(3, gs.RING_CONS), 2)

    sc.stream(1, tag, llrs)
    sc.emit("swait", 100000)
    sc.done()
    sc.rd(gs.REG_POOL, 0, 0x1F)
    sc.rd(gs.ring_reg(3, gs.RING_CONS), 3)
    sc.finish()


def scenario_result_backpressure(sc):
    sc.start()
    sc.setup()
    dec = gs.DEC_DCI if sc.build == "handset" else gs.DEC_UCI
    sc.comment("slow record writes, rejected descriptors queue up between admissions")
    sc.emit("bp", 95, 95, 0, 0, 95)
    # list field 0 stands for L = 16 in the L=16 build, so A below 12 is rejected there
    a, list_size = (40, 0) if sc.list_max < 16 else (11, 4)
    for index in range(12):
        sc.decode(dec, a, 200, list_size, 0, status=gs.ST_INVALID)
        sc.decode(dec, a, 200, list_size, 2, status=gs.ST_INVALID)
        gs.short_decode(sc, ring=1, list_size=sc.random_list())
        gs.short_decode(sc, ring=3, list_size=sc.random_list())
    sc.done()
    sc.emit("bp", 0, 0, 0, 0, 0)
    sc.finish()


SCENARIOS = {
    "page_bursts":        scenario_page_bursts,
    "tag_cfg_strobes":    scenario_tag_cfg_strobes,
    "ring_off_full_slot": scenario_ring_off_full_slot,
    "result_backpressure": scenario_result_backpressure,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--build", choices=sorted(gs.BUILDS), default="handset")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    sc = gs.Scenario(opts.build, opts.seed)
    SCENARIOS[opts.scenario](sc)
    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    sc.write(out / "scenario.txt")
    print(f"{opts.scenario}: {len(sc.lines)} lines, {sc.next_job - 1} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
