# Guwahati-SCL

Guwahati-SCL is a 5G NR polar control-channel codec subsystem in
SystemVerilog. It decodes with CRC-aided successive-cancellation list
decoding (list size 1 to 8, mother code 32 to 1,024 bits) on two decoder
cores, predicts the finish cycle of every job before it admits it, and
includes rate recovery, LLR intake with soft combining, code construction,
an encoder and rate matcher, and the host, memory and result ports. Two
builds come from one RTL tree: a handset build (DCI and PBCH decoding up to
N = 512, UCI encoding) and a small-cell build (UCI decoding up to N = 1,024,
DCI and PBCH encoding).

```
 LLR stream --> gw_intake --+               +--> gw_core 0 --+
                            |               |                |
 AXI4-Lite --> gw_host <====+==> gw_recovery+--> gw_core 1 --+--> gw_result --> AXI4 memory, irq
 (registers,  (rings,       |               |                |
  rings)       arbiter)     +--> gw_sched --+--> gw_enc -----+
                                  gw_construct
```

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one folder per unit; `rtl/gw_handset.f` and `rtl/gw_smallcell.f` are the file lists |
| dv/ | Testbenches and test lists (`tests.toml`), unit and top level |
| model/ | Python reference model (`gwmodel`) |
| doc/ | Specification (`interface.rst`), architecture, design review, verification plan and known issues |
| sw/ | Register header for software |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 synthesis |
| formal/ | SymbiYosys proofs of the scheduler pool and queues and of the path manager |
| scripts/ | Test runner, elaboration check, table generator, mutant flow |

## Use

The test command, which CI runs after installing the Python packages of
`requirements.txt`, is:

```
make lint elab test mutants
```

`make test TESTS=name` runs the tests whose names contain `name`.
`make mutants` applies each deliberate test bug of `dv/mutants/table.tsv`
to a copy of the tree and runs its catching test. `make synth SYN_TOP=module`
synthesizes one module for ASAP7 and reports its timing, and `make bler` runs
the error-rate sweep of the reference model. Neither runs in CI.

## Status

All ten units are in RTL and connected in `gw_top` for both builds, and the
test suite (`make test`, 97 tests) passes. The following features run end to
end at the top level, checked against the reference model and py3gpp:

- descriptor rings with four priorities, the 16-entry pending pool with
  per-ring reservation, completion ring, interrupts with coalescing;
- LLR intake with tag generations, reader hold and saturating combining;
- rate recovery in every rate-matching mode, with the uplink channel
  deinterleaver and shared recoveries;
- code construction at run time with Rate-0, Rate-1 and repetition
  shortcuts, PC bits and segmentation;
- CA-SCL decoding at L = 1 to 8 on two cores, bit-exact against the model in
  the full-tree walk and with shortcuts, with RNTI lists for DCI;
- exact-time prediction and deadline admission, with the actual finish equal
  to the predicted finish on every job of every top-level test;
- encoding of DCI, PBCH and UCI (N up to 1,024, PC bits, segmentation,
  channel interleaver), bit for bit against py3gpp and the model;
- memory errors, invalid descriptors, and reset in mid-traffic.

py3gpp 0.6.0 rate-matches by repetition only and has no puncturing,
shortening, uplink channel interleaver or PC bits. Codes it covers (N = 512
downlink, PBCH) are checked against py3gpp directly, and the others against
the reference model, whose encoder matches py3gpp wherever py3gpp applies
(`model_py3gpp`).

The following table gives the measured results. Each figure names the
command that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| 48 PDCCH candidates (N = 512, L = 8) with PBCH combining, last LLR to last result | 10,082 cycles | 48,000 cycles | `make test TESTS=top_dr9_pdcch48` |
| N = 1,024 rate-1/2 decode at L = 8 (small-cell) | 2,105 cycles | 3,500 cycles | `make test TESTS=top_n1024_latency` |
| Jobs with actual finish different from predicted | 0 | 0 | `make test` (every top-level test) |
| Core utilization, 40 short UCI jobs (small-cell) | 90.2 % | none given | `make test TESTS=top_dr7_uci_utilization` |
| BLER gap to floating-point CA-SCL at 1 % BLER, L = 8 | 0.0 dB (N = 512), 0.02 dB (N = 1,024), about 0.1 dB uncertainty | 0.25 dB | sweep of model/README.md, section 8 (1,500 to 2,000 frames a point); `make bler` repeats it with 2,000 frames a point |
| Rate recovery throughput | 6.8 to 7.9 LLRs per cycle, by mode | 8 LLRs per cycle | `make test TESTS=recovery_rate` |
| Mutants killed (deliberate test bugs) | 25 of 30, 2 waived as equivalent, 3 listed survivors | every one killed or proved equivalent | `make mutants` |
| Worst setup slack after synthesis, ASAP7 slow corner, 2.604 ns | gw_core −915 ps with 30 % input delay on its ports, −229 ps register to register (702,040 cells, handset), gw_enc +230 ps, gw_construct +729 ps (handset) and +654 ps (small-cell) | 0 ps or more | `make synth` (gw_core; the register-to-register figure is a query of the same netlist), `make synth SYN_TOP=gw_enc`, `make synth SYN_TOP=gw_construct SYN_BUILD=...` |

gw_core misses the 2.604 ns clock after synthesis and is not pipelined for
it yet. The full 1 % BLER measurement, coverage, the formal runs in CI and
the layout are not done yet. The known-issues list in
doc/verification.rst, section 5, gives these and every other open item.
