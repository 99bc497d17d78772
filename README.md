# Louver-ENC

Release 1.0 (the VERSION register reads 0x00010000).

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
  bits, sticky interrupts, known-answer self-test and RAM clearing out of reset.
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
| `make pnr` | the layout build through synthesis, the router, the layout check and the equivalence check of the routed netlist (outside CI) |
| `make eq-layout`, `make gate` | the equivalence check of an existing layout netlist, and its gate-level runs from X (outside CI) |

A clean clone with an empty HOME passed `.ci/run` in 13 minutes 48 seconds on
8 cores.

## Measured results

Targets are the requirements'. Each figure names the make target and the
build that measured it (default: 8 ports and 4 pipelines, layout: 2 and 2,
smoke: 1 and 1).

| figure | target | measured | make target, build |
| --- | --- | --- | --- |
| Latency, unbackpressured beats | 48 cycles, no variation | 48 min, 48 max over 24,236 beats; 48 over all 3,162,049 beats of the load run | `make test-top-latency TB_TOOL=verilator` and `make load`, default, Verilator |
| Load: 16 port-directions at line rate, 16-byte fragments, 1,000,000 cycles | no US stall, no deadline miss | 100.0 % of line rate offered on all 16; 0 deadline misses; no US drop; 1,555,477 blocks issued for 1,555,477 needed, every one recorded for the reuse rule and none used twice | `make load`, default, Verilator, seed 1 |
| Pipeline occupancy under that load | reported | 39.1 % on each of the 4 pipelines | `make load`, default, Verilator |
| Recovery after 10,000 injected input faults | at least 99 % of ports correct at the next fragment | 17,816 of 17,816 probes correct (100 %) | `make recovery`, default, Verilator, seed 7 |
| DS throughput, one port, long encrypted fragments | one beat a cycle | one beat a cycle, TREADY never low | `make test-top-throughput`, default, simulator |
| Clock, slow corner (ASAP7 RVT, SS), synthesis | 533 MHz (1.876 ns) | met with 65 ps to spare by the synthesis estimate of the layout; 1,171,724 cells, 286,025 registers | `make synth`, default |
| Layout at 533 MHz, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | not met: 1,234 router DRC violations (190 shorts) at the pin edges of the register-file macros, so the flow refused parasitic extraction and no slack is signed off; the global-route estimate met setup by 23 ps (doc/microarchitecture.rst, Layout) | `make pnr`, layout |
| Equivalence of the routed netlist | proved | proved equal to its RTL, the whole design with its 26 macros compared at their pins, in about 3 minutes | `make pnr` and `make eq-layout`, layout |
| Gate level, from X | one top-level test passes; control outputs known after reset | routed and synthesized netlists: the random test of `test-top-layout` passes (63,748 checks), and every control output is known after reset (8,350 checks) | `make gate`, layout |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every cover bin | lines 99.6 % (1,653 of 1,660), branches 94.8 % (7,319 of 7,724); 88 of 88 cover bins hit, 7 more marked unreachable with a reason | `make coverage`, unit tests and smoke and layout in Verilator |
| Mutants | every one killed, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| Formal proofs | pass | 5 of 5 proved (ordering, credits, reuse-freedom, grants, fail-closed combine) | `make formal` |
| Murphi models | no error within 5 minutes | 5 runs, no error, the longest 3.3 minutes (5.7 million states) | `make model` |

The second opinion of the simulator agrees: `make load TB_TOOL=sim` gave
0 deadline misses and 39.1 % occupancy, and `make recovery TB_TOOL=sim`
17,795 of 17,795 probes. The Murphi figures come from the models as they
stand, which this release did not change, and were not rerun for it.

## Known issues

Each line is a miss, a part not yet built or a weakness we know of.

- `make pnr` fails on the layout build. Two attempts at closure and the
  release run all left router DRC violations at the pin edges of the
  `fakeregfile_128x64` macros (best 734 with one short, on an earlier RTL;
  the release 1,234 with 190 shorts), so the flow refused parasitic
  extraction and no run has signed-off slack at either corner. The 533 MHz
  clock therefore rests on the synthesis and global-route estimates. The
  next steps are a keep-out on the pin side of the register files and a
  registered write mask per macro.
- The equivalence proof takes every x of the reference as a don't-care,
  because the reference writer reports a constant x in the top level that
  we have not traced. A deliberate test fault (one output buffer of the
  routed netlist made an inverter) was found, but only after 15 minutes,
  against 3 minutes for the proof.
- The statistics counters are written only when an event touches them, but
  synthesis runs without clock gates and the library's flops have no enable,
  so every enable became a hold multiplexer. `lve_err_stats` alone grew from
  84,305 to 99,109 cells (`make synth SYNTH_TOP=lve_err_stats`). Synthesis
  of the unit with clock gating allowed gave 81,161 cells with 1,158 clock
  gates, but the design has no clock-gate wrapper yet and the flow does not
  insert gates.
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

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `lve.f` (synthesis list) and `lve_macros_sim.f` (simulation models of the ASAP7 macros) |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | the top-level testbench and its C reference model |
| `dv/gate/` | the reset check of a netlist and the kit's cell models it reads |
| `dv/formal/`, `dv/murphi/`, `dv/mutants/` | proofs, protocol models and the mutant table |
| `doc/` | specification and notes |
| `syn/` | constraints, the layout build, its flow settings, hooks and layout check |
| `tools/` | the tool include and notes |
