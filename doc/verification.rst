==========================================
Guwahati-SCL Polar Codec: Verification
==========================================

1. Approach
===========

The block has one transaction-level reference model in Python with NumPy
(model/gwmodel). It is written from the interface specification and 3GPP
TS 38.212 by engineers who do not read the RTL, and it is the source of every
expected value, together with py3gpp where py3gpp covers a case. Where the
model and the RTL disagree, the specification decides which one is fixed.

Simulation runs in Verilator with assertions on, x-initial and x-assign
unique and a random initial state (+verilator+rand+reset+2). Every testbench
has a cycle watchdog, so a hang fails the test. Tests are declared in
tests.toml files under dv/ and run by ``make test``.

2. Test plan
============

The following table lists the test groups and what each one checks.

.. list-table::
   :header-rows: 1

   * - Group
     - Location
     - Checks
   * - Model
     - dv/model
     - py3gpp cross-check of the model encoder, encode and decode round
       trips, shortcut equivalence (design review DR-1), case generators
   * - Encoder unit
     - dv/unit/enc
     - Coded bits bit for bit against py3gpp (DCI and PBCH at N = 512) and
       the model, compute time equal to the specification's formula
   * - Core unit
     - dv/unit/core
     - Decisions, metrics, chosen path, payload and decode cycle count
       against the model, N 32 to NMAX, L 1 to 8, shortcuts off and on
   * - Sorter unit
     - dv/unit/path
     - 16-to-8 selection and the tie rule against a testbench reference
   * - Construction unit
     - dv/unit/construct
     - Node map, information table, parameters and cycle count against the
       model for every job type and rate-matching mode
   * - Recovery unit
     - dv/unit/recovery
     - Recovered groups against the model in every mode, memory errors
   * - Intake, host, scheduler and result units
     - dv/unit/*
     - Unit behaviour against testbench references written from the
       specification
   * - Top level
     - dv/top
     - End-to-end decodes and encodes, errors, backpressure, reset in
       mid-traffic, the design review cases

3. Cover points
===============

The following cover points must be hit by the test suite.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Every rate-matching mode, including E one below and one above the
       puncture/shorten boundary and E above N
     - recovery, construction, encoder, top level
   * - N = 32, 64, 128, 256, 512 and 1024
     - core, construction, top level
   * - L = 1, 2, 4 and 8
     - core, top level
   * - Each node type taken as a shortcut and walked
     - core
   * - Sorter ties on metric, on parent slot and on bit
     - sorter, core
   * - All paths failing CRC
     - core, top level
   * - DCI with each of four RNTI list entries matching
     - core, top level
   * - Segmented UCI and PC bits with and without the row-weight bit
     - construction, encoder, core (small-cell)
   * - Pool full, completion ring full, ring wrap-around
     - top level
   * - Memory error on each requester
     - top level
   * - Reset during a read burst, a write burst and a stream segment
     - top level

4. Known issues
===============

Each line gives an item that is missing, failing or unmet, and the reason.
