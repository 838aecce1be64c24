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
| syn/ | Synthesis and layout configuration |
| scripts/ | Test runner, elaboration check, table generator, mutant flow |

## Use

The test command, which CI runs after installing the Python packages of
`requirements.txt`, is:

```
make lint elab test
```

`make test TESTS=name` runs the tests whose names contain `name`.

## Status

The features that run today and the results measured so far are listed
below. Everything else is in the known-issues list of
doc/verification.rst, section 4.
