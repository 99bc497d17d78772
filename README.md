# Louver-ENC

Release 1.1 (the VERSION register reads 0x00010100).

Louver-ENC is an AES-128 counter-mode encryption engine for the line card of
a 10 Gb/s symmetric PON OLT. It encrypts every fragment payload of up to eight
ports in both directions, holds 2,064 keys and 8,192 port IDs per engine,
switches keys at an announced frame and adds a fixed latency of 48 cycles at
533 MHz. The engine builds every counter block itself from the direction, the
frame count and the block index, never by incrementing a 128-bit counter, and
keeps a high-water mark per key slot so that no counter block is used twice
under one key. Downstream fails closed.

```
 s_ds/s_us[p] -> intake + frame tracker (x16) --beats--> combine: delay line, ring, XOR (x16) -> m_ds/m_us[p]
                    | ops          \ block ticks              ^ decisions        ^ keystream
                    v               v                        |                  |
               port control (x8) --decisions--> CB generator (x16) -> EDF scheduler 16 -> 4
               classifier (4-way H3 + stash), switch                          |
               scheduler, key store, reuse guards                    AES-128 pipeline (x4)
 APB4 -> registers, commands, statistics, interrupt, known-answer self-test
```

## Features

- Eight ports, each with a 64-bit AXI4-Stream input and output per direction.
  Downstream has TREADY; upstream is never stalled.
- Port-ID classifier per port: 1,024 entries in four hashed ways of 256 rows
  with an 8-entry stash, updated hitlessly over APB.
- Two key slots per ONU for 128 ONUs per port plus a broadcast pair. Keys are
  write-only and zeroized on command.
- Key switches at an announced frame, taken per direction at the first
  fragment of that frame, with an upstream grace window for the old slot.
  Announcements in the past, onto the active, empty or stale slot, or while a
  switch is half taken or in its grace window are refused with a result code.
- Frame counts are trusted only in sequence, so a corrupted or lost frame mark
  or a framer restart is recovered by the next frame start.
- Four AES-128 pipelines with composite-field S-boxes and the key expanded
  beside every block, shared by 16 port-directions under earliest-deadline
  scheduling.
- Per-class error policy: downstream drops every faulty fragment, upstream
  flags or drops by a policy bit. Per-class fragment and byte counters of 48
  bits on gated clocks, sticky interrupts, known-answer self-test and RAM
  clearing out of reset.
- Key store protection: every stored key is two (72,64) SECDED codewords
  with the row number folded into the check bits, so one flipped bit per half
  is corrected, two are detected and a read of the wrong row is refused. An
  uncorrectable key never encrypts or decrypts: the fragment is a key error
  and the slot is poisoned until it is reloaded. A scrubber per port reads
  all 258 key rows at a programmable interval and repairs corrected rows in
  free merge cycles, without changing the 48-cycle latency. Corrected and
  uncorrectable counts, the last error, scrub passes, two interrupts and
  error injection on a key load are in the registers.
- One configuration struct (`lve_pkg::lve_cfg_t`) sizes every unit. The
  default build has 8 ports and 4 pipelines, the layout build 2 and 2, the
  smoke build 1 and 1.

The interface, registers and every rule a user can observe are specified in
[doc/interface.rst](doc/interface.rst). The unit boundaries are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the review of the
plan in [doc/design_review.rst](doc/design_review.rst). The register header
for software is [include/lve_regs.h](include/lve_regs.h).

## Building and testing

The test command is `make ci`, which runs lint, elab, formal, mutants,
coverage and test. `.ci/run` installs the packages it needs and calls it.
The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, layout and smoke builds |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every unit test in the simulator and in Verilator, and the top-level tests in the simulator |
| `make test-NAME`, `make test-top-NAME` | one unit test, one top-level test (`TB_TOOL=verilator` runs it in Verilator) |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the mutant table in `dv/mutants` against its tests |
| `make coverage` | line and branch coverage of the unit tests and of the top-level tests in Verilator on the smoke and layout builds, and the test plan's cover points |
| `make model` | the Murphi models in `dv/murphi` (outside CI) |
| `make load`, `make recovery` | the one-million-cycle load run and the 10,000-fault campaign, in Verilator on the default build (outside CI) |
| `make synth` | the default build synthesized and timed at the slow corner (outside CI) |
| `make pnr` | every unit of the layout build through synthesis, the router, the equivalence check of the routed netlist and the layout check (outside CI); `PNR_UNITS=...` picks units |
| `make pnr-whole` | the same for the whole layout build (outside CI) |
| `make eq-layout`, `make gate` | the equivalence check of an existing layout netlist, and its gate-level runs from X (outside CI) |
| `make ecc_long` | the key store flip test for twelve rounds at two more seeds, in Verilator on the default build (outside CI) |

A clean clone with an empty HOME passed `.ci/run` in 37 minutes 18 seconds on
8 cores, while a load run, a layout run and a synthesis run shared the
machine for its first 20 minutes (`test`: 100 passed, 0 failed).

## Measured results

Targets are the requirements'. Each figure names the make target and the
build that measured it (default: 8 ports and 4 pipelines, layout: 2 and 2,
smoke: 1 and 1).

| figure | target | measured | make target, build |
| --- | --- | --- | --- |
| Latency, unbackpressured beats | 48 cycles, no variation | 48 min, 48 max over 34,739 beats; 48 over all 3,169,090 beats of the load run; both with the scrubber at its shortest interval and repairs forced by single flips | `make test-top-latency TB_TOOL=verilator` and `make load`, default, Verilator |
| Load: 16 port-directions at line rate, 16-byte fragments, 1,000,000 cycles | no US stall, no deadline miss | 100.0 % of line rate offered on all 16; 0 deadline misses; no US drop; 1,558,979 blocks issued for 1,558,979 needed, every one recorded for the reuse rule and none used twice; scrubber at interval 1 with 540 to 859 corrected reads a port from forced flips | `make load`, default, Verilator, seed 1 |
| Pipeline occupancy under that load | reported | 39.1 % on each of the 4 pipelines | `make load`, default, Verilator |
| Recovery after 10,000 injected input faults | at least 99 % of ports correct at the next fragment | 17,792 of 17,792 probes correct (100 %), on the RTL before the statistics clock gates and the last intake and key store timing changes | `make recovery`, default, Verilator, seed 7 |
| DS throughput, one port, long encrypted fragments | one beat a cycle | one beat a cycle, TREADY never low | `make test-top-throughput`, default, simulator |
| Scrub pass at full load | within the specification's bound, 258 (max(N, 7) + 80) cycles | every port's passes within the bound at intervals 16 and 1, with all 16 port-directions at line rate; port 0 took 4,208 cycles at N = 16 (bound 24,768) and 1,872 at N = 1 (bound 22,446) | `make test-top-ecc_scrub_rate`, default, simulator |
| Clock, slow corner (ASAP7 RVT, SS), synthesis | 533 MHz (1.876 ns) | met with 92 ps to spare by the synthesis estimate of the layout; 1,296,013 cells, 325,924 registers, 104 macros (as in release 1.0) | `make synth`, default |
| Layout at 533 MHz per unit, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | not met on this release's RTL: 7 of 8 units meet every criterion (worst setup slack 225.33 ps at WC, worst hold slack 4.88 ps at WC, hold buffers at most 2.1 % of a unit's cells), and port control left 3 router DRC violations (1 short) at a register file's pin edge; port control met every criterion on the RTL before the last key store change (setup 196.05 ps, hold 13.27 ps at BC) (doc/microarchitecture.rst, Layout) | `make pnr`, layout, per unit |
| Layout at 533 MHz, whole build | reported | not met: this release's RTL left 6 router DRC violations (2 shorts) at the pin edges of two register files, so the flow refused extraction and there is no signed-off slack; the best run, before key store protection, left 3, with setup slack 160.48 ps at WC, hold slack 13.72 ps at BC and 2,174 hold buffers in 351,297 cells | `make pnr-whole`, layout |
| Equivalence of the routed netlists | proved | every unit run that reached a routed netlist proved equal to its RTL, each in under a minute (port control on the RTL before its last key store change); the whole build before key store protection in about 2.5 minutes; this release's whole-build and port control runs stopped at extraction and left no routed netlist | `make pnr`, `make pnr-whole`, layout |
| Gate level, from X | one top-level test passes; control outputs known after reset | synthesized netlist of this release: the random test of `test-top-layout` passes (63,761 checks) and every control output is known after reset (8,350 checks); this release has no routed netlist of the whole build, and the routed netlist before key store protection passed both (63,748 and 8,350 checks) | `make gate`, layout |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every cover bin | lines 99.3 % (1,962 of 1,976), branches 94.1 % (7,866 of 8,363); 149 of 149 cover bins hit, 9 more marked unreachable with a reason; 23 of 23 cover properties of the RTL hit | `make coverage`, unit tests and smoke and layout in Verilator |
| Mutants | every one killed, at most two waived | 36 of 38 killed, 2 waived as equivalent (one proved by eqy, one by argument with an assertion) | `make mutants` |
| Formal proofs | pass | 6 of 6 proved (ordering, credits, reuse-freedom, grants, fail-closed combine, the key store code over every key, row pair and flip pair) | `make formal` |
| Murphi models | no error within 5 minutes | 5 runs, no error, the longest 3.3 minutes (5.7 million states) | `make model` |

The Murphi figures come from the models as they stand, which this release
did not change, and were not rerun for it. The second opinion of the
simulator was not rerun for this release.

## Known issues

Each line is a miss, a part not yet built or a weakness we know of.

- `make pnr-whole` fails on the whole layout build. This release's RTL left
  6 router DRC violations (2 shorts) where the router comes down through a
  via inside a register file, between its supply strips, to reach a pin, so
  the flow refused extraction and there is no signed-off slack or routed
  netlist of the whole build. Two attempts at closure (halos of 2 and 5 um,
  after the macro track alignment) left 3 at best. The next step is an
  obstruction over the strip between the register files' pins and their own
  M4 obstruction (doc/microarchitecture.rst, Layout). `make pnr` fails on
  the port control unit for the same reason (3 violations on this release's
  RTL, none on the RTL before its last key store change), and passes on the
  other seven units.
- The equivalence proof of a netlist takes every x of the reference as a
  don't-care when the reference writer reports one. In the layout build the
  only x is the unreachable default of 16 two-way selects, so the proof is
  sound there (doc/microarchitecture.rst, Layout), but a new x in the RTL
  would be taken the same way without a trace. A deliberate test fault was
  found in 15 minutes, against 3 minutes for the proof.
- On DS, after the sink has held TREADY low, the delay line drains one entry
  a cycle, including entries of dropped fragments, so the output can run a
  few cycles behind until a gap in the input. The specification states this
  as a departure from the plan.
- CI runs the top-level tests in the simulator on the default build and in
  Verilator on the smoke and layout builds only, because the Verilator build
  of the default testbench takes about ten minutes. The default build runs
  in Verilator in `make load`, `make recovery` and `TB_TOOL=verilator`.
- The Murphi protocol model never runs US traffic and zeroize together, and
  checks liveness only without both. The pipeline model leaves out frame
  counts that go down after a switch, the broadcast context and a second
  ONU; a run that includes falling frame counts found a planted forwarding
  fault but takes more than five minutes (a directed unit test now covers
  that case).
- The burst test changes no frame length in the middle of a frame and
  combines no burst error with a header, descriptor or length fault on the
  same fragment.
- The CB generator has no unit testbench of its own and is tested at the top.
- Frame counts must stay below 2^48 - 1, where the reuse guard's carry would
  wrap.
- The check stage and the repair's two empty merge cycles take block 0's
  slack from 8 cycles to 4, and the worst merge wait of a DS op from 2 cycles
  to 5 (doc/microarchitecture.rst, key store protection). The load and
  latency runs meet every deadline at the scrubber's shortest interval with
  forced repairs, but with half the margin of release 1.0.
- A scrub read or repair can wait up to 75 cycles for a merge cycle when
  software issues commands to one port at the bus's full rate with both
  lanes at their contract rate, so the specification states 80 cycles where
  the plan had 64. The unit test measured at most 13.
- The 16 check bits of each key row sit in flops beside the key macro, as
  planned, which adds about 4,100 registers per port (about 145,000 cells in
  the default build).
- Mutant m35 (the zeroize response select in `lve_port_ctrl`) survives and is
  waived as equivalent by argument, with an assertion that checks the
  argument in every run. No eqy or mcy proof was run for it.
- The Murphi models do not include the scrubber, repairs or poisoning. The
  repair's read-check-write pass and its merge rules were checked by the
  port control unit test and, during design, by a search of merge schedules
  whose script is not kept in the repository, not by a model.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `lve.f` (synthesis list) and `lve_macros_sim.f` (simulation models of the ASAP7 macros) |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | the top-level testbench and its C reference model |
| `dv/gate/` | the reset check of a netlist and the kit's cell models it reads |
| `dv/formal/`, `dv/murphi/`, `dv/mutants/` | proofs, protocol models and the mutant table |
| `doc/` | specification and notes |
| `syn/` | constraints, the layout build and its unit tops, the flow settings, hooks and layout check |
| `tools/` | the tool include and notes |
