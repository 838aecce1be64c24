# ============================================================================
# gen_known.py : known payload bit scenarios
# ============================================================================

import numpy as np

from gwmodel import construct
from gwmodel import params as gwparams

KNOWN_BITS = 32
FRAME_TRIES = 4000

# block SNR in dB at which three combined blocks often fail without known bits and pass with them
PBCH_SNR = -12.0
UCI_SNR = -7.5

# TS 38.212 PBCH payload interleaver pattern G
PBCH_PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4, 9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26,
                27, 28, 29, 31)
PBCH_SFN_HRF = PBCH_PATTERN[:11]
PBCH_SSB_INDEX = PBCH_PATTERN[11:14]

# ----------------------------------------------------------------------------
# Masks and values
# ----------------------------------------------------------------------------


def mask_of(bits):
    mask = 0
    for bit in bits:
        mask |= 1 << int(bit)
    return mask


def value_of(payload, mask):
    value = 0
    for bit in range(min(KNOWN_BITS, len(payload))):
        if mask >> bit & 1 and int(payload[bit]) & 1:
            value |= 1 << bit
    return value


def random_mask(sc, a, density):
    bits = min(KNOWN_BITS, a)
    chosen = sc.rng.random(bits) < density
    if not chosen.any():
        chosen[int(sc.rng.integers(0, bits))] = True
    return mask_of(np.flatnonzero(chosen))


def flip_bits(sc, mask, count):
    """Value bits to invert, count of them inside the mask."""
    bits = [bit for bit in range(KNOWN_BITS) if mask >> bit & 1]
    return mask_of(sc.rng.choice(bits, size=min(count, len(bits)), replace=False))


def outside_bits(sc, mask):
    # value bits outside the mask are ignored by the block
    return int(sc.rng.integers(0, 1 << 32)) & ~mask & 0xFFFFFFFF


def model_decode(g, sc, job_type, llrs, a, e, list_size, rntis=(), mask=0, value=0, first_list=0, shortcuts=None):
    from gwmodel import decoder
    options = g.known_words(mask, value)
    if first_list:
        options["first_list"] = first_list
    return decoder.decode(job_type, np.asarray(llrs, dtype=np.int8), a, e, list_size, list(rntis),
                          shortcuts=tuple(shortcuts or sc.shortcuts), fork=sc.fork, **options)


def model_cycles(sc, job_type, a, e, mask, shortcuts=None):
    from gwmodel import decoder
    options = {"known_mask": mask, "known_value": 0} if mask else {}
    return int(decoder.decode_cycles(job_type, a, e, tuple(shortcuts or sc.shortcuts), fork=sc.fork, **options))


def passes(g, result, payload):
    return int(result["status"]) == g.ST_OK and np.array_equal(np.asarray(result["payload"]) & 1,
                                                         np.asarray(payload) & 1)


# ----------------------------------------------------------------------------
# Worst mask
# ----------------------------------------------------------------------------

def worst_mask(sc, job_type, a, e, shortcuts=None):
    """Worst mask of the model's search and its D, checked against construction and random masks."""
    from gwmodel import known
    shortcuts = construct.shortcut_enables(shortcuts or sc.shortcuts)
    cycles, mask = known.worst_mask(job_type, a, e, shortcuts, sc.build)
    if model_cycles(sc, job_type, a, e, mask, shortcuts) != cycles:
        raise RuntimeError(f"worst mask {mask:08x} of type {job_type} A={a} E={e} does not give D = {cycles}")
    for _ in range(64):
        trial = random_mask(sc, a, float(sc.rng.uniform(0.05, 1.0)))
        if model_cycles(sc, job_type, a, e, trial, shortcuts) > cycles:
            raise RuntimeError(f"mask {trial:08x} of type {job_type} A={a} E={e} beats the worst mask")
    sc.comment(f"worst mask of type {job_type} A={a} E={e}: {mask:08x}, D = {cycles} "
               f"(zero mask {model_cycles(sc, job_type, a, e, 0, shortcuts)})")
    return mask, cycles


# ----------------------------------------------------------------------------
# Codewords and frames
# ----------------------------------------------------------------------------

def bch_codeword(g, sc, hrf=None):
    """py3gpp BCH codeword and its CRC input, which the model must re-encode exactly."""
    import py3gpp
    from gwmodel import decoder, encoder
    mib = sc.rng.integers(0, 2, 24)
    hrf = int(sc.rng.integers(0, 2)) if hrf is None else hrf
    bits = np.asarray(py3gpp.nrBCH(mib, int(sc.rng.integers(0, 1024)), hrf, 64, 0, int(sc.rng.integers(0, 1008))),
                      dtype=np.int64).ravel()
    clean = np.where(bits == 0, 100, -100).astype(np.int8)
    result = decoder.decode(g.DEC_PBCH, clean, 32, 864, 8, [], shortcuts=sc.shortcuts, fork=sc.fork)
    payload = np.asarray(result["payload"], dtype=np.int64) & 1
    if int(result["status"]) != g.ST_OK or not np.array_equal(encoder.encode(g.ENC_PBCH, payload, 864), bits):
        raise RuntimeError("model does not re-encode the py3gpp BCH codeword")
    if payload[0] != hrf:
        raise RuntimeError("half-frame bit of the BCH codeword is not a_0")
    return payload, bits


def combined_frames(g, sc, job_type, a, e, payload, bits, mask, blocks, snr, amplitude, rntis=(), list_size=8):
    """Received blocks whose sum the zero-mask decode fails and the known-bit decode passes."""
    value = value_of(payload, mask)
    for tries in range(1, FRAME_TRIES + 1):
        received = [sc.channel(bits, snr, amplitude) for _ in range(blocks)]
        contents = np.zeros(e, dtype=np.int8)
        for block in received:
            contents = g.accumulate(contents, block)
        if int(model_decode(g, sc, job_type, contents, a, e, list_size, rntis)["status"]) != g.ST_CRC_FAIL:
            continue
        if not passes(g, model_decode(g, sc, job_type, contents, a, e, list_size, rntis, mask, value), payload):
            continue
        sc.comment(f"frame of {blocks} blocks at {snr} dB kept after {tries} draws")
        return received
    raise RuntimeError(f"no frame of type {job_type} A={a} E={e} at {snr} dB fails without and passes with "
                       f"mask {mask:08x}")


def combining_round(g, sc, tag, job_type, a, e, payload, bits, masks, snr, amplitude, rntis=(), list_sizes=(8,)):
    blocks = combined_frames(g, sc, job_type, a, e, payload, bits, masks[0], 3, snr, amplitude, rntis)
    buffer = sc.arm(tag, e, accumulate=True)
    sc.emit("zero", buffer, e)
    contents = np.zeros(e, dtype=np.int8)
    start = sc.generation.get(tag, 0)
    for index, received in enumerate(blocks, start=1):
        contents = g.accumulate(contents, received)
        gen = (start + index) & 0xFF
        sc.comment(f"tag {tag}, block {index} into generation {gen}")
        for list_size in list_sizes:
            sc.decode(job_type, a, e, list_size, index % 4, llrs=contents.copy(), tag=tag, gen=gen, in_addr=buffer,
                      rntis=rntis)
            for mask in masks:
                sc.decode(job_type, a, e, list_size, (index + 1) % 4, llrs=contents.copy(), tag=tag, gen=gen,
                          in_addr=buffer, rntis=rntis, known_mask=mask, known_value=value_of(payload, mask))
        sc.stream(100 * tag + index, tag, received)
        sc.emit("swait", 300000)
    sc.done()


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

def scenario_known_pbch(g, sc):
    sc.start()
    sc.setup()
    if sc.build == "handset":
        sc.comment("py3gpp BCH codewords combined over three SS blocks")
        everything = 0xFFFFFFFF & ~mask_of(PBCH_SSB_INDEX)
        for tag in (2, 3, 4):
            payload, bits = bch_codeword(g, sc, hrf=1 if tag == 2 else None)
            masks = [mask_of(PBCH_SFN_HRF), everything] + ([1] if tag == 2 else [])
            combining_round(g, sc, tag, g.DEC_PBCH, 32, 864, payload, bits, masks, PBCH_SNR, 10.0,
                            list_sizes=(8, 2))
    else:
        sc.comment("model UCI codewords combined over three blocks")
        a, e = 40, 160
        for tag in (2, 3, 4):
            payload = sc.rng.integers(0, 2, a)
            payload[0] |= tag == 2
            payload, bits = sc.codeword(g.DEC_UCI, a, e, payload=payload)
            masks = [mask_of(range(24)), 0xFFFFFFFF] + ([1] if tag == 2 else [])
            combining_round(g, sc, tag, g.DEC_UCI, a, e, payload, bits, masks, UCI_SNR, 10.0,
                            list_sizes=(8, 2))
        sc.comment("py3gpp BCH payloads encoded with words 10 and 11 set")
        for _ in range(3):
            payload, bits = bch_codeword(g, sc)
            known_encode(g, sc, g.ENC_PBCH, 32, 864, payload, 0xFFFFFFFF, int(sc.rng.integers(0, 1 << 32)))
    sc.finish()


def known_encode(g, sc, job_type, a, e, payload, mask, value, ring=3):
    def set_words(words):
        words[10], words[11] = mask & 0xFFFFFFFF, value & 0xFFFFFFFF
    return sc.encode(job_type, a, e, ring, payload=payload, before_post=set_words)


def dci_candidates(g, sc, masks, coresets, sizes):
    """48 candidates over four CORESETs, each with the known bits of its format."""
    segments = []
    for coreset in range(coresets):
        buffer = sc.arm(coreset, 16 * g.CCE_LLRS)
        llrs = sc.channel(sc.rng.integers(0, 2, 16 * g.CCE_LLRS), -10.0, 4.0)
        rnti = 0x4000 + coreset
        formats = {a: sc.rng.integers(0, 2, a) for a in sizes}
        for start, level, a in ((0, 8, sizes[0]), (8, 4, sizes[1])):
            _, bits = sc.codeword(g.DEC_DCI, a, level * g.CCE_LLRS, rnti=rnti, payload=formats[a])
            llrs[start * g.CCE_LLRS:(start + level) * g.CCE_LLRS] = sc.channel(bits, 3.0, 12.0)
        rntis = (rnti, 0xFFFF)
        for start, level in ((0, 8), (8, 8), (0, 4), (4, 4), (8, 4), (12, 4)):
            e = level * g.CCE_LLRS
            for a in sizes:
                offset = start * g.CCE_LLRS
                mask = masks[(a, e)]
                sc.decode(g.DEC_DCI, a, e, 8, 1 + coreset % 2, llrs=llrs[offset:offset + e], tag=coreset, gen=1,
                          in_addr=buffer + offset, rntis=rntis, known_mask=mask,
                          known_value=value_of(formats[a], mask))
        segments.append(llrs)
    return segments


def scenario_known_pdcch48(g, sc):
    if sc.build != "handset":
        raise RuntimeError("the blind search needs the handset build")
    sc.start(watchdog=4_000_000)
    sc.setup()
    coresets, sizes = 4, (40, 70)
    masks = {}
    for a in sizes:
        for level in (8, 4):
            masks[(a, level * g.CCE_LLRS)], _ = worst_mask(sc, g.DEC_DCI, a, level * g.CCE_LLRS)
    pbch_mask, _ = worst_mask(sc, g.DEC_PBCH, 32, 864)

    pbch_tag = 8
    pbch_buffer = sc.arm(pbch_tag, 864, accumulate=True)
    sc.emit("zero", pbch_buffer, 864)
    pbch_payload, pbch_bits = bch_codeword(g, sc)
    blocks = [sc.channel(pbch_bits, -3.0, 10.0) for _ in range(coresets)]
    sc.comment("PBCH jobs with the worst mask, one per SS block generation")
    running = np.zeros(864, dtype=np.int8)
    for gen, block in enumerate(blocks, start=1):
        running = g.accumulate(running, block)
        sc.decode(g.DEC_PBCH, 32, 864, 8, 0, llrs=running.copy(), tag=pbch_tag, gen=gen, in_addr=pbch_buffer,
                  known_mask=pbch_mask, known_value=value_of(pbch_payload, pbch_mask))

    sc.comment("48 PDCCH candidates with the worst mask of their code")
    first_candidate = sc.next_job
    segments = dci_candidates(g, sc, masks, coresets, sizes)
    last_candidate = sc.next_job - 1

    sc.comment("CORESETs and SS blocks share the stream")
    for index in range(coresets):
        sc.stream(10 + index, index, segments[index], gap=5)
        sc.stream(20 + index, pbch_tag, blocks[index], gap=5)
    sc.emit("swait", 2000000)
    sc.done(2000000)
    sc.emit("latency", 10 + coresets - 1, first_candidate, last_candidate, 48000)
    sc.finish()


def noisy_known(g, sc, job_type, a, e, list_size, ring, mask, snr_db=None, flips=0, payload=None, rntis=None,
                outside=False, **extra):
    """Decode of a noisy codeword with the mask's values taken from its payload."""
    if not gwparams.fields_ok(job_type, a, e, build=sc.build, known_mask=mask):
        raise RuntimeError(f"type {job_type} A={a} E={e} with mask {mask:08x} is not a valid decode")
    if rntis is None:
        rntis = (int(sc.rng.integers(1, 0xFFF0)),) if job_type == g.DEC_DCI else ()
    if payload is None:
        payload = sc.rng.integers(0, 2, a)
    payload, bits = sc.codeword(job_type, a, e, rnti=rntis[0] if rntis else 0, payload=payload)
    snr_db = float(sc.rng.uniform(0.0, 6.0)) if snr_db is None else snr_db
    llrs = sc.channel(bits, snr_db, float(sc.rng.uniform(6, 30)))
    value = value_of(payload, mask) ^ (flip_bits(sc, mask, flips) if flips else 0)
    if outside:
        value |= outside_bits(sc, mask)
    return sc.decode(job_type, a, e, list_size, ring, llrs=llrs, rntis=rntis, known_mask=mask, known_value=value,
                     **extra)


def invalid_known(g, sc, job_type, a, e, mask, value=0):
    if gwparams.fields_ok(job_type, a, e, 4, 1, sc.build, known_mask=mask):
        raise RuntimeError(f"model accepts mask {mask:08x} for A={a}")
    sc.comment(f"mask {mask:08x} at or above A = {a}")
    sc.decode(job_type, a, e, 4, int(sc.rng.integers(0, 4)), status=g.ST_INVALID, rntis=(0x1234,) if
              job_type == g.DEC_DCI else (), known_mask=mask, known_value=value)


def scenario_known_fields(g, sc):
    sc.start()
    sc.setup()
    handset = sc.build == "handset"
    list_sizes = sorted({1, 2, 8, sc.list_max})

    sc.comment("a_0 known with value 1")
    if handset:
        for list_size in list_sizes:
            payload, _ = bch_codeword(g, sc, hrf=1)
            noisy_known(g, sc, g.DEC_PBCH, 32, 864, list_size, 0, 1, snr_db=1.0, payload=payload)
        for a, e in ((12, 64), (40, 432), (140, 864)):
            payload = sc.rng.integers(0, 2, a)
            payload[0] = 1
            for list_size in list_sizes:
                noisy_known(g, sc, g.DEC_DCI, a, e, list_size, 1, 1, snr_db=2.0, payload=payload)
    else:
        for a, e in ((12, 40), (40, 160), (401, 1300)):
            payload = sc.rng.integers(0, 2, a)
            payload[0] = 1
            for list_size in list_sizes:
                noisy_known(g, sc, g.DEC_UCI, a, e, list_size, 1, 1, snr_db=2.0, payload=payload)

    sc.comment("every payload bit known, and the last one alone")
    if handset:
        for a, e in ((12, 64), (32, 200), (31, 432)):
            noisy_known(g, sc, g.DEC_DCI, a, e, 8, 2, (1 << a) - 1, snr_db=1.0)
            noisy_known(g, sc, g.DEC_DCI, a, e, 8, 2, 1 << (a - 1), snr_db=1.0)
        payload, _ = bch_codeword(g, sc)
        noisy_known(g, sc, g.DEC_PBCH, 32, 864, 8, 2, 0xFFFFFFFF, snr_db=-1.0, payload=payload)
        noisy_known(g, sc, g.DEC_PBCH, 32, 864, 8, 2, 1 << 31, snr_db=-1.0, payload=payload)
    else:
        for a, e in ((12, 40), (31, 200), (32, 100)):
            noisy_known(g, sc, g.DEC_UCI, a, e, 8, 2, (1 << a) - 1, snr_db=1.0)
            noisy_known(g, sc, g.DEC_UCI, a, e, 8, 2, 1 << (a - 1), snr_db=1.0)

    sc.comment("value bits outside the mask")
    for _ in range(4):
        if handset:
            noisy_known(g, sc, g.DEC_DCI, 40, 432, 8, 3, random_mask(sc, 40, 0.5), outside=True)
        else:
            noisy_known(g, sc, g.DEC_UCI, 40, 160, 8, 3, random_mask(sc, 40, 0.5), outside=True)

    if not handset:
        sc.comment("parity-check payloads, A = 12 to 19")
        for a in range(12, 20):
            for e in (int(sc.rng.integers(a + 9, 120)), int(sc.rng.integers(200, 1000))):
                noisy_known(g, sc, g.DEC_UCI, a, e, sc.random_list(), a % 4, random_mask(sc, a, 0.5))
                noisy_known(g, sc, g.DEC_UCI, a, e, sc.random_list(), a % 4, (1 << a) - 1)
        sc.comment("segmented payloads with a_0 and a_31 known, odd A carries a filler bit")
        for a, e in ((361, 1088), (401, 1300), (1013, 2200), (360, 1088), (500, 2000)):
            noisy_known(g, sc, g.DEC_UCI, a, e, 8, 2, 0x8000_0001, snr_db=3.0)
            noisy_known(g, sc, g.DEC_UCI, a, e, sc.random_list(), 2, 0xFFFF_FFFF, snr_db=1.0)

    sc.comment("mask bits at or above A give INVALID")
    if handset:
        invalid_known(g, sc, g.DEC_DCI, 12, 200, 1 << 12)
        invalid_known(g, sc, g.DEC_DCI, 31, 200, 1 << 31, value=0xFFFFFFFF)
        invalid_known(g, sc, g.DEC_DCI, 20, 200, 0xFFFFF | 1 << 25)
    else:
        invalid_known(g, sc, g.DEC_UCI, 12, 200, 1 << 12)
        invalid_known(g, sc, g.DEC_UCI, 31, 200, 1 << 31, value=0xFFFFFFFF)
        invalid_known(g, sc, g.DEC_UCI, 19, 200, 0x7FFFF | 1 << 19)

    sc.comment("encode jobs ignore words 10 and 11")
    if handset:
        for a, e in ((12, 64), (19, 300), (40, 500), (400, 1200)):
            known_encode(g, sc, g.ENC_UCI, a, e, sc.rng.integers(0, 2, a), 0xFFFFFFFF, 0xFFFFFFFF)
            known_encode(g, sc, g.ENC_UCI, a, e, sc.rng.integers(0, 2, a), 1 << 31, 0x5555AAAA)
    else:
        for a, e in ((12, 100), (40, 432), (140, 864)):
            known_encode(g, sc, g.ENC_DCI, a, e, sc.rng.integers(0, 2, a), 0xFFFFFFFF, 0xFFFFFFFF)
            known_encode(g, sc, g.ENC_DCI, a, e, sc.rng.integers(0, 2, a), 1 << 20, 0xA5A5A5A5)
        payload, _ = bch_codeword(g, sc)
        known_encode(g, sc, g.ENC_PBCH, 32, 864, payload, 0xFFFFFFFF, 0)
    sc.finish()


def known_search(g, sc, job_type, a, e, list_size, first_list, attempt, masks, status=None, rntis=(), tries=6000):
    """LLRs, mask and values whose first passing attempt is the given one, or that fail every attempt.

    A dense mask can leave too few frames that pass late, so a new mask is
    drawn from masks() every 1,000 tries."""
    status = g.ST_OK if status is None else status
    for count in range(tries):
        if count % 1000 == 0:
            mask = masks()
        low, high = (6.0, 12.0) if attempt == 1 and status == g.ST_OK else (-4.0, 2.0)
        if job_type == g.DEC_PBCH:
            low, high = low - 8.0, high - 8.0
        payload, bits = sc.codeword(job_type, a, e, rnti=rntis[0] if rntis else 0)
        llrs = sc.channel(bits, float(sc.rng.uniform(low, high)), float(sc.rng.uniform(6, 30)))
        value = value_of(payload, mask)
        if status != g.ST_OK and sc.rng.random() < 0.5:
            value ^= flip_bits(sc, mask, 1)
        result = model_decode(g, sc, job_type, llrs, a, e, list_size, rntis, mask, value, first_list)
        if int(result["attempt"]) == attempt and int(result["status"]) == status:
            return llrs, mask, value
    raise RuntimeError(f"no LLRs of type {job_type} A={a} E={e} with known bits end at attempt {attempt} "
                       f"of L_1 = {first_list}, L = {list_size}")


def scenario_known_adapt(g, sc):
    sc.adaptive = True
    sc.start()
    sc.setup()
    if sc.build == "handset":
        codes = [(g.DEC_DCI, 40, 432), (g.DEC_DCI, 12, 64)]
    else:
        codes = [(g.DEC_UCI, 40, 160), (g.DEC_UCI, 30, 100)]
    pairs = [(8, 1), (4, 1), (8, 3)] + ([(16, 1), (16, 5)] if sc.list_max >= 16 else [])
    for job_type, a, e in codes:
        for list_size, first_list in pairs:
            count = len(g.attempt_sizes(first_list, list_size))
            for attempt in range(1, count + 1):
                rntis = (int(sc.rng.integers(1, 0xFFF0)),) if job_type == g.DEC_DCI else ()
                llrs, mask, value = known_search(g, sc, job_type, a, e, list_size, first_list, attempt,
                                                 lambda: random_mask(sc, a, float(sc.rng.uniform(0.2, 0.9))),
                                                 rntis=rntis)
                sc.comment(f"L = {list_size}, L_1 = {first_list}, mask {mask:08x}: attempt {attempt} passes")
                sc.decode(job_type, a, e, list_size, attempt % 4, llrs=llrs, rntis=rntis, first_list=first_list,
                          known_mask=mask, known_value=value)
            sc.comment(f"L = {list_size}, L_1 = {first_list}: every attempt fails")
            rntis = (int(sc.rng.integers(1, 0xFFF0)),) if job_type == g.DEC_DCI else ()
            llrs, mask, value = known_search(g, sc, job_type, a, e, list_size, first_list, count,
                                             lambda: random_mask(sc, a, 0.5), status=g.ST_CRC_FAIL, rntis=rntis)
            sc.decode(job_type, a, e, list_size, 0, llrs=llrs, rntis=rntis, first_list=first_list, known_mask=mask,
                      known_value=value)
    if sc.build == "handset":
        sc.comment("PBCH passing at attempt 2 with the SFN and half-frame bits known")
        llrs, mask, value = known_search(g, sc, g.DEC_PBCH, 32, 864, 8, 1, 2, lambda: mask_of(PBCH_SFN_HRF))
        sc.decode(g.DEC_PBCH, 32, 864, 8, 1, llrs=llrs, first_list=1, known_mask=mask, known_value=value)
    else:
        sc.comment("segmented UCI with a_0 to a_31 known")
        for first_list in (1, 2):
            payload, bits = sc.codeword(g.DEC_UCI, 401, 1300)
            llrs = sc.channel(bits, float(sc.rng.uniform(-1.0, 3.0)), 12.0)
            sc.decode(g.DEC_UCI, 401, 1300, 8, 2, llrs=llrs, first_list=first_list, known_mask=0xFFFFFFFF,
                      known_value=value_of(payload, 0xFFFFFFFF))
    sc.finish()


def scenario_known_wrong(g, sc):
    sc.start()
    sc.setup()
    if sc.build == "handset":
        codes = [(g.DEC_DCI, 40, 432), (g.DEC_DCI, 140, 864), (g.DEC_PBCH, 32, 864)]
    else:
        codes = [(g.DEC_UCI, 40, 160), (g.DEC_UCI, 15, 100), (g.DEC_UCI, 200, 600), (g.DEC_UCI, 401, 1300)]
    for job_type, a, e in codes:
        for flips in (1, 2, 5, 32):
            for snr_db in (8.0, 1.0):
                mask = 0xFFFFFFFF if a >= KNOWN_BITS and flips == 32 else random_mask(sc, a, 0.6)
                list_size = int(sc.rng.choice(sorted({1, 4, 8, sc.list_max})))
                sc.comment(f"type {job_type} A={a}: {flips} wrong values under mask {mask:08x}, {snr_db} dB")
                noisy_known(g, sc, job_type, a, e, list_size, flips % 4, mask, snr_db=snr_db, flips=flips)
    sc.comment("zero LLRs give alpha = 0 and a hard decision of 0 at every known leaf")
    zero_codes = [(g.DEC_DCI, 32, 200), (g.DEC_PBCH, 32, 864)] if sc.build == "handset" else \
        [(g.DEC_UCI, 32, 100), (g.DEC_UCI, 19, 100), (g.DEC_UCI, 401, 1300)]
    for job_type, a, e in zero_codes:
        mask = (1 << min(a, KNOWN_BITS)) - 1
        rntis = (0x5A5A,) if job_type == g.DEC_DCI else ()
        for list_size in sorted({1, 8, sc.list_max}):
            for value in (mask, 0):
                sc.decode(job_type, a, e, list_size, 1, llrs=np.zeros(e, dtype=np.int8), rntis=rntis,
                          known_mask=mask, known_value=value)
    if sc.build == "handset":
        sc.comment("a_0 known as 1 on a payload with a_0 = 0")
        payload, _ = bch_codeword(g, sc, hrf=0)
        noisy_known(g, sc, g.DEC_PBCH, 32, 864, 8, 0, 1, snr_db=4.0, payload=payload, flips=1)
    else:
        sc.comment("a_31 wrong in a segmented job with a filler bit")
        noisy_known(g, sc, g.DEC_UCI, 401, 1300, 8, 0, 0x8000_0001, snr_db=4.0, flips=1)
    sc.finish()


def scenario_known_n1024(g, sc):
    if sc.build == "handset":
        raise RuntimeError("the N = 1,024 decode needs the small-cell or L=16 build")
    sc.start()
    sc.setup(shortcuts=(True, True, True))
    a, e = 501, 1024
    list_sizes = (16, 8) if sc.list_max >= 16 else (8,)
    for shortcuts in ((True, True, True), (True, True, True, True)):
        if shortcuts != sc.shortcuts:
            sc.shortcuts = shortcuts
            sc.wr(g.REG_CTRL, sc.ctrl_value())
        mask, cycles = worst_mask(sc, g.DEC_UCI, a, e)
        for list_size in list_sizes:
            sc.comment(f"L = {list_size}, SPC {'on' if len(shortcuts) == 4 else 'off'}, D = {cycles}")
            job_id, _ = noisy_known(g, sc, g.DEC_UCI, a, e, list_size, 0, mask, snr_db=2.0)
            sc.done()
            sc.emit("cycmax", job_id, 3500)
    sc.finish()


def scenario_known_sweep(g, sc):
    sc.start()
    sc.setup()
    sizes = range(6, 10) if sc.build == "handset" else range(5, 11)
    for n_log2 in sizes:
        for _ in range(6):
            if sc.build == "handset":
                a, e = g.dci_code(sc, n_log2)
                job_type = g.DEC_DCI
            else:
                a, e = g.uci_code(sc, n_log2)
                job_type = g.DEC_UCI
            mask = random_mask(sc, a, float(sc.rng.uniform(0.05, 1.0)))
            flips = int(sc.rng.choice([0, 0, 0, 1, 3]))
            noisy_known(g, sc, job_type, a, e, sc.random_list(), int(sc.rng.integers(0, 4)), mask,
                        snr_db=float(sc.rng.uniform(-1.0, 5.0)), flips=flips, shift=int(sc.rng.integers(0, 3)))
    sc.finish()


def register(g):
    for name, scenario in (
        ("known_pbch",     scenario_known_pbch),
        ("known_pdcch48",  scenario_known_pdcch48),
        ("known_fields",   scenario_known_fields),
        ("known_adapt",    scenario_known_adapt),
        ("known_wrong",    scenario_known_wrong),
        ("known_n1024",    scenario_known_n1024),
        ("known_sweep",    scenario_known_sweep),
    ):
        g.SCENARIOS[name] = lambda sc, scenario=scenario: scenario(g, sc)
