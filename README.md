# Louver-ENC

Release 1.6.1 (the VERSION register reads 0x00010601).

Louver-ENC is an AES-128 counter-mode encryption engine for the line card of
a 10 Gb/s symmetric PON OLT. It encrypts every fragment payload of up to eight
ports in both directions, holds 2,064 keys and 8,192 port IDs per engine,
switches keys at an announced frame and adds a fixed latency of 48 cycles at
533 MHz. The engine builds every counter block itself from the direction, the
frame count and the block index, never by incrementing a 128-bit counter, and
keeps a high-water mark per key slot so that no counter block is used twice
under one key. The transmit direction fails closed.

Software can load one session key per ONU context instead of the data keys:
the engine derives the data keys from it with AES-CMAC and computes or
checks the integrity code of management messages under a key derived from
it too, so no data key or integrity key crosses the bus.

The same RTL also builds the ONU side of the link: one port, one key
context, burst-mode transmit on US and line-paced receive on DS. A field of
the configuration struct gives the build its role, and every direction
takes its behaviour from whether it transmits or receives. A third build
serves four 25 Gb/s ports on 128-bit streams with five pipelines, where
every beat carries a whole keystream block. A payload gives the same
ciphertext in every build.

The ONU build masks every AES S-box, in its pipeline and in its management
core, against first-order power and field measurement. The AES state and
round key travel in four shares from the pipeline's input stage to its
output register, every S-box is two non-complete cubic layers refreshed
with fresh random bits, and a generator of twenty Trivium instances gives
the 1,248 random bits of each cycle. Software seeds the generator before it
may load a key. Masking changes no output, latency or rate, and a field of
the configuration struct turns it on for any build.

```
 s_ds/s_us[p] -> intake + frame tracker (x16) --beats--> combine: delay line, ring, XOR (x16) -> m_ds/m_us[p]
 (default build shown; the 25G build has 8 port-directions, 4 port controls and 5 pipelines)
                    | ops          \ block ticks              ^ decisions        ^ keystream
                    v               v                        |                  |
               port control (x8) --decisions--> CB generator (x16) -> EDF scheduler 16 -> 4
               classifier (4-way H3 + stash), switch                          |
               scheduler, key store, reuse guards                    AES-128 pipeline (x4)
 APB4 -> registers, commands, statistics, interrupt, known-answer self-test
           \-> management crypto unit: session-key store, message buffer, AES-CMAC core
               (derived keys go to the key store through the key load path)
 masked builds: SEED registers -> mask generator (20 Trivium instances) -> every pipeline and the core
```

## Features

- Eight ports, each with a 64-bit AXI4-Stream input and output per direction,
  all with TREADY (the 25G build: four ports on 128-bit streams). The transmit direction (DS on the OLT) may backpressure,
  and the receive direction (US on the OLT) is never stalled.
- Port-ID classifier per port: 1,024 entries in four hashed ways of 256 rows
  with an 8-entry stash, updated hitlessly over APB.
- Two key slots per ONU for 128 ONUs per port plus a broadcast pair. Keys are
  write-only and zeroized on command.
- Key switches at an announced frame, taken per direction at the first
  fragment of that frame, with an upstream grace window for the old slot.
  Announcements in the past, onto the active, empty or stale slot, or while a
  switch is half taken or in its grace window are refused with a result code.
- Frame counts are trusted only in sequence, so a corrupted or lost frame mark
  or a framer restart is recovered by the next frame start. Frames are up to
  524,280 bytes long in every build, which holds a 125 us frame at 25 Gb/s.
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
- ONU build (`lve_top_onu`): one port and one pipeline, the ONU's own key
  pair and the broadcast pair, a 16-row classifier, burst-mode transmit on
  US with several bursts a frame and full rate after an idle gap, and DS
  receive that filters other ONUs' port IDs as port-ID errors. Its transmit
  keystream is the OLT's receive keystream for the same key and frame.
- 25G build (`lve_top_25g`): four OLT ports with 16-byte beats, five
  pipelines, 1,032 keys and 4,096 port IDs. A transmit input takes a beat a
  cycle, each beat takes one keystream block, and the receive inputs are
  checked against a window contract of a 25 Gb/s line. A transmit op that has
  waited more than 5 merge cycles goes ahead of receive, so that block 0 keeps
  3 cycles of slack at the 25G receive contract.
- Key derivation and message integrity, in every build: a management
  crypto unit beside the register block with a session-key store (one key
  per unicast ONU context, 1,024 in the default build, with the key store's
  code, poisoning and a background scrub, and a read of a zero row after
  every key read, so no key stays on a macro's outputs), a 2,048-byte
  message buffer and
  an iterative AES-128 core built from the pipelines' round logic. Commands
  load a session key, derive a data key into slot A or B (performing exactly
  a key load of the slot), and generate or check a 4- or 8-byte AES-CMAC MIC
  over a message with a header of direction and length. The arguments, the
  buffer, the MIC registers, the key registers and the CMD writes of key
  and management commands take secure privileged accesses only, and a load
  is refused unless all four key registers were written since the last one.
  A zeroize aborts a running MIC. The self-test adds the RFC 4493 16-byte and
  40-byte AES-CMAC examples.
- First-order masked S-boxes (`masked` in the configuration struct, on in
  the ONU build and in a masked smoke build kept for tests): four shares,
  the inversion as x^254 = (x^26)^49 in two cubic layers of which every
  output share sees at most three input shares, each share function a
  module that synthesis keeps as a boundary, a refresh after each layer,
  the key schedule's S-boxes in the same layers, and a recombination that
  reads only the output block's share registers. The two layers sit at the
  two stage registers of a round, so the pipeline keeps its 22 cycles and
  the engine its 48. A pipeline and the core split the block and the key
  apart, each with its own masks, and add them share by share after the
  input registers, so the first AddRoundKey is never formed in clear. They
  take zero key and block unless their input is valid.
- Mask generator: twenty Trivium instances of 64 bits a cycle keyed from one
  128-bit seed with distinct IVs, a register for the fan-out, and a shadow
  set that warms up on a reseed while the running set keeps giving bits.
  SEED0 to SEED3 take a seed only when all four words were written since the
  last take, STATUS shows seeded, and a key load, session-key load or derive
  before seeding ends with result not seeded.
- One configuration struct (`lve_pkg::lve_cfg_t`) sizes every unit and names
  the role, the beat width and masking. The default build has 8 ports and 4
  pipelines, the layout build 2 and 2, the smoke build 1 and 1, all OLT with
  8-byte beats, the ONU build 1 and 1 and masked, and the 25G build 4 and 5
  with 16-byte beats. The masked smoke build is the smoke build with
  masking.

The interface, registers and every rule a user can observe are specified in
[doc/interface.rst](doc/interface.rst). The unit boundaries are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the review of the
plan in [doc/design_review.rst](doc/design_review.rst). The register header
for software is [include/lve_regs.h](include/lve_regs.h).

## Building and testing

The test command is `make ci`, which runs lint, elab, formal, mutants,
coverage, link and test side by side and closes with the count of tests
passed and failed. `.ci/run` installs the packages it needs and calls it.
The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, layout, smoke, masked smoke, ONU and 25G builds |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every unit test in the simulator and in Verilator, and the top-level tests in the simulator |
| `make test-NAME`, `make test-top-NAME`, `make test-onu-NAME`, `make test-25g-NAME`, `make test-smoke_masked-NAME` | one unit test, one top-level test, one top-level test on the ONU, 25G or masked smoke build (`TB_TOOL=verilator` runs it in Verilator); `make test-top-25g` runs every top-level test on the 25G build (outside CI) |
| `make link` | the link test of an OLT and an ONU back to back in Verilator (`test-link`) and in the simulator (`test-link-sim`), and its run on a copy of the RTL with a deliberate direction-bit bug (`test-link-dirbug`) |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the mutant table in `dv/mutants` against its tests |
| `make mutant-proofs` | the eqy proofs of the waived mutants (outside CI) |
| `make coverage` | line and branch coverage of the unit tests and of the top-level tests in Verilator on the smoke, layout, ONU and 25G builds, and the test plan's cover points |
| `make model` | the Murphi models in `dv/murphi` (outside CI) |
| `make leakage`, `make leakage-bugs` | the fixed-versus-random t-test of the masked pipeline and core at two seeds, and its run on two copies of the RTL with deliberate masking bugs, each of which must leak (outside CI) |
| `make cone`, `make cone-bug` | the fan-in cone check of the synthesized masked S-box, round, pipeline and core (no output share sees its own input share, the recombination sees only the last round's shares, and no cone of the pipeline or core starts at both a key input and a block input), and its run on two copies with deliberate test bugs (a share function given its missing share, and the key added to the block before the split), each of which must fail (outside CI) |
| `make mask-synth`, `make mask-figures`, `make mask-unchanged` | the masked S-box, round, pipeline, core, generator and ONU management unit synthesized and timed alone, their cells against the unmasked units, and the check that the unmasked pipeline's netlist is unchanged by the keep setting (outside CI) |
| `make formal-mask` | proofs that the masked S-box and its layers compute their maps for every sharing and refresh (outside CI, fails today, see known issues) |
| `make load`, `make recovery` | the one-million-cycle load run and the 10,000-fault campaign, in Verilator on the default build (outside CI) |
| `make load-onu`, `make recovery-onu`, `make load-25g`, `make recovery-25g` | the same on the ONU and 25G builds (outside CI; `TB_LONG_TOOL=sim` runs them in the simulator) |
| `make synth` | the default build synthesized and timed at the slow corner (outside CI); `SYNTH_TOP=lve_top_onu` or `SYNTH_TOP=lve_top_25g` takes the ONU or 25G build, and `SYNTH_TOP=lve_top_layout SYNTH_EXTRA_FILES=syn/lve_top_layout.sv` or `SYNTH_TOP=lve_top_smoke SYNTH_EXTRA_FILES=dv/lint/lve_top_smoke.sv` the layout or smoke build (`lve_top_smoke_masked` with `dv/lint/lve_top_smoke_masked.sv` the masked smoke build) |
| `make pnr` | every unit of the layout build through synthesis, the router, the equivalence check of the routed netlist and the layout check (outside CI); `PNR_UNITS=...` picks units |
| `make pnr-whole` | the same for the whole layout build (outside CI) |
| `make pnr-onu`, `make pnr-25g` | every unit of the ONU or 25G build, the same way (outside CI); `PNR_ONU_UNITS=...` and `PNR_25G_UNITS=...` pick units |
| `make eq-layout`, `make gate` | the equivalence check of an existing layout netlist, and its gate-level runs from X (outside CI) |
| `make eq-hier` | the layout build synthesized with seven units kept as modules and proved equal to its RTL in parts, the top's logic with the units as black boxes and then each unit open (outside CI) |
| `make ecc_long` | the key store flip test for twelve rounds at two more seeds, in Verilator on the default build (outside CI) |
| `make bounds` | the merge search and the 25G admission model at their documented settings, failing on any bound passed (outside CI) |
| `make test-mask_complete_bug` | the non-completeness test on a copy of the RTL in which one share function takes its missing share, which must fail (in `make test`) |
| `make test-mc-k2fault`, `make test-top-merge_reach`, `make test-25g-merge_reach` | the unit testbench of the management crypto unit on a copy of the RTL with a deliberate K2 fault, which must fail the self-test (in `make test`); merge_worst with the stated merge waits required to be reached (outside CI, fails today, see known issues) |

A clean clone of release 1.6.1 with an empty HOME passed `.ci/run` in 15
minutes 5 seconds on an idle machine of 8 cores (`make ci` 902 s; `test`:
254 passed, 0 failed; 184 coverage data files merged; `make link`: 5
passed; `make mutants`: 78 rows; `make formal`: 16 jobs). A second clean
clone of the same commit passed `.ci/run` on another machine of 8 cores,
with `make ci` taking 2,041 s (`test` 2,016 s, 254 passed, 0 failed).

## Measured results

Targets are the requirements'. Each figure names the make target and the
build that measured it (default: 8 ports and 4 pipelines, layout: 2 and 2,
smoke: 1 and 1, all OLT with 8-byte beats; smoke_masked: the smoke build
masked; onu: the ONU build, masked; 25g: 4 ports and 5 pipelines with
16-byte beats). A row says which release's RTL it ran on. The RTL of
release 1.6.1 differs from release 1.6 in five mended faults (the CB
generator's pairing of a fragment taken as received with its last tick, the
width of the per-fragment byte sums, the reuse guards' mark sweep, the
injection disarm at the zeroize CMD write and the session-key scrub's
assertion bookkeeping), in the register unit's seed ports for the ONU
layout, and in VERSION. The layouts of all three builds were made anew on
this RTL, so no ECO script or patch exists for them. A row that names
release 1.6 or earlier was not run again.

| figure | target | measured | make target, build |
| --- | --- | --- | --- |
| Latency, unbackpressured beats | 48 cycles, no variation | 48 min, 48 max over 34,652 beats on both directions (34,672 in the simulator); 48 over all 3,169,200 beats of the load run (and over 3,169,360 in the simulator's load run); both with the scrubber at its shortest interval and repairs forced by single flips; release 1.6.1 | `make test-top-latency` (Verilator and simulator) and `make load` (both tools), default |
| Latency, ONU build (masked), both directions | 48 cycles, no variation | 48 min, 48 max over 1,909 beats (1,908 in the simulator), with US bursts after idle gaps; 48 over all 382,855 beats of the ONU load run (385,769 in the simulator); both with repairs forced by single flips; release 1.6.1 | `make test-onu-latency` and `make load-onu`, onu, Verilator and simulator |
| Latency, 25G build, both directions | 48 cycles, no variation | 48 min, 48 max over 9,248 beats (9,239 in Verilator); 48 over all 2,243,708 unheld beats of the 25G load run in the simulator and all 2,240,472 in Verilator; release 1.6.1 | `make test-25g-latency` and `make load-25g`, 25g, simulator and Verilator |
| Load: 16 port-directions at line rate, 16-byte fragments, 1,000,000 cycles | no US stall, no deadline miss | 100.0 % of line rate offered on all 16; 0 deadline misses; no US drop; 1,558,971 blocks issued for 1,558,971 needed, every one recorded for the reuse rule and none used twice. In the simulator, with its own random stream: 100.0 % offered on all 16, 0 misses, no US drop, 1,558,960 blocks issued for 1,558,960 needed, all recorded, none used twice; release 1.6.1 | `make load` (Verilator) and `make load TB_LONG_TOOL=sim` (simulator), default, seed 1 |
| Load, ONU build (masked): both directions at line rate on 16-byte fragments, US in bursts with gaps, 1,000,000 cycles | no receive stall, no deadline miss | DS (receive) 100.0 % of line rate, US (transmit) 88.9 % offered in bursts separated by idle line words; 0 deadline misses; no DS contract error; 188,748 blocks issued for 188,748 needed, all recorded for the reuse rule. In the simulator: DS 100.0 %, US 89.7 %, 0 misses, 190,219 blocks issued for 190,219 needed, all recorded; release 1.6.1 | `make load-onu` (Verilator) and `make load-onu TB_LONG_TOOL=sim`, onu, seed 1 |
| Load, 25G build: 8 port-directions at 25 Gb/s on 16-byte fragments, 1,000,000 cycles, with 84 transmit surges after idle gaps, 89 stretches of 8-byte receive fragments at the contract rate and 92 of realigned tails | no receive stall or contract error, no deadline miss, every transmit output at line rate | receive 100.0 % of line rate offered and carried on all 4 ports; transmit 100.6 to 100.7 % offered and carried; 0 deadline misses; no contract error; 2,199,251 blocks issued for 2,199,251 needed, all recorded for the reuse rule. In Verilator (92 surges, 92 dense stretches, 86 realigned tails, its own random stream): receive 100.0 % and transmit 100.7 % offered and carried on all 4 ports, 0 misses, no contract error, 2,194,903 blocks issued for 2,194,903 needed, all recorded; release 1.6.1 | `make load-25g TB_LONG_TOOL=sim` (simulator) and `make load-25g` (Verilator), 25g, seed 1 |
| Pipeline occupancy under load | reported | 39.1 % on each of the 4 pipelines (default, both tools) and 19.0 % on the ONU's one masked pipeline (19.1 % in the simulator); 25G: 44 % on average, 91.2, 69.8, 40.5, 15.5 and 3.4 % on pipelines 0 to 4, which take grants by rank (91.7, 70.2, 40.3, 14.7 and 3.1 % in Verilator); release 1.6.1 | `make load`, `make load-onu`, `make load-25g`, both tools |
| Recovery after 10,000 injected input faults | at least 99 % of ports correct at the next fragment | release 1.6.1: default 17,866 of 17,866 probes correct (100 %) in Verilator and 17,796 of 17,796 in the simulator; onu (masked) 17,724 of 17,724 (17,726 of 17,726 in the simulator); 25g 17,904 of 17,904 in the simulator (18,038 of 18,038 in Verilator); all 10,000 faults injected in each | `make recovery`, `make recovery-onu`, `make recovery-25g`, Verilator and `TB_LONG_TOOL=sim`, seed 7 |
| DS throughput, one port, long encrypted fragments | one beat a cycle | default: one beat a cycle, TREADY never low; 25g: 15,643 of 15,643 beats offered accepted in 16,000 cycles, a beat a cycle, with a block per beat; release 1.4's figures, and both tests pass in this release's CI | `make test-top-throughput`, default; `make test-25g-throughput`, 25g; simulator |
| Scrub pass at full load | within the specification's bound, 258 (max(N, 7) + 80) cycles | every port's passes within the bound at intervals 16 and 1, with all 16 port-directions at line rate; release 1.5 (CI) | `make test-top-ecc_scrub_rate`, default, simulator (CI) |
| Key derive, time from the CMD write to done | within 60 cycles more than a key load of the same slot | 52 cycles more (60 against 8), the same with the fragment path idle and at full load; release 1.4's figure, and the test, which requires the bound, passes in this release's CI | `make test-top-mc_timing`, default, simulator |
| MIC generate and check, time from the CMD write to done | 200 cycles for 48 bytes, 3,400 for 2,048 bytes | 164 cycles for 48 bytes, 2,914 for 2,048 bytes, the same idle and at full load; the unit alone 95 + 22 ceil(n / 16) cycles; release 1.4's figures, and the test, which requires the bounds, passes in this release's CI | `make test-top-mc_timing`, default, simulator; `make test-mc` |
| Clock, slow corner (ASAP7 RVT, SS), synthesis | 533 MHz (1.876 ns) | release 1.6.1, met by every build with the synthesis estimate of the layout, with no flip-flop left untimed in any: default 74 ps, 1,337,373 cells, 335,437 registers, 117 macros; onu (masked) 35 ps, 2,203,270 cells, 79,738 registers, 3 macros; 25g 113 ps, 840,250 cells, 197,919 registers, 71 macros; layout 125 ps, 392,076 cells, 92,876 registers, 30 macros; smoke 85 ps, 202,944 cells, 48,105 registers, 17 macros; smoke_masked 63 ps, 2,210,290 cells, 80,176 registers. The latest paths of both masked builds are in a masked round's stage B | `make synth` with `SYNTH_TOP` as above, each build |
| Masked units, synthesis alone at 533 MHz | two stages a round at 533 MHz; cells and random bits reported | met: masked S-box +18 ps, masked round +13 ps, masked pipeline +68 ps, masked core +5 ps, generator +371 ps, ONU management unit +23 ps. Cells (registers): masked S-box 9,064 (125) against 165 (16) unmasked; masked round 197,185 (3,735) against 5,350 (846); masked pipeline 1,889,550 (23,914) against 45,244 (5,962); masked core 137,587 (4,596); generator 57,115 (12,779); ONU management unit 145,504 (6,205). Random bits: 1,248 a cycle (768 entry masks, 480 refresh, 24 per S-box layer); release 1.6.1 | `make mask-synth`, `make mask-figures`, unit tops in `syn/units` |
| Unmasked pipeline unit with the share functions kept as boundaries, and with the round functions moved into the package | netlist unchanged | byte-identical netlist with and without the keep setting, and before and after the round functions moved: 45,244 cells, 5,962 registers, the same as releases 1.3 to 1.5; release 1.6.1 | `make mask-unchanged`, layout unit top |
| Cone check of the synthesized masked units | no output share's cone reaches its own input share; the recombination's cone holds only the last round's state shares; no cone starts at both a key input and a block input | holds: S-box unit 32 + 32 layer registers, round unit 640 layer-1, 512 stage B state and 512 stage B key share registers, pipeline 128 output bits each starting at exactly the four share registers of round 9; entry rule on 24,150 endpoints of the pipeline and 9,382 of the core, 128 key and 128 block bits seen in each, none together; the routed round unit of the ONU layout holds too. The copy with a share function given its missing share fails in the S-box and round units, and the copy with the key added to the block before the split (the entry of release 1.5) fails the entry rule in the pipeline and the core, with 128 endpoints each; release 1.6, not run again, whose masked RTL is that of release 1.6.1 | `make cone`, `make cone-bug`, `make cone-layout` |
| Leakage, fixed versus random, 100,000 blocks a class, two seeds | no point past 4.5 with the same sign in both runs; the deliberate-bug copies must leak | clean: no leaking point, largest pipeline \|t\| 4.81 and 4.13, core 4.14 and 4.25 (31,344 and 89,430 points); entry masks zero: 130 leaking points in the pipeline and 128 in the core; refresh zero: 2 in the pipeline and 11 in the core, on S-box output shares only; release 1.6, not run again, whose masked RTL is that of release 1.6.1 | `make leakage`, `make leakage-bugs` |
| Layout at 533 MHz per unit, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | release 1.6.1, met by all 27 units, each with the layout check passed: the 9 units of the layout build (worst setup 122.37 ps, worst hold 7.06 ps), the 10 of the ONU build with the masked round and the mask generator as units (the register unit with its seed path at its ports; worst setup 160.04 ps, worst hold 1.34 ps at WC in the management unit) and the 8 of the 25G build (worst setup 137.69 ps, worst hold 4.99 ps) | `make pnr`, `make pnr-onu`, `make pnr-25g` |
| Layout at 533 MHz, whole layout build | reported | release 1.6.1: met, every net routed, no router DRC violation, setup slack 211.41 ps at WC, hold slack 4.76 ps at BC, 3,428 hold buffers in 422,013 cells, 30 macros, layout check passed | `make pnr-whole`, layout |
| Equivalence of the routed netlists | proved | release 1.6.1: every routed unit netlist of the three builds (27 units) and the routed netlist of the whole layout build (30 macros compared at their pins) proved equal to its RTL, with no x in any reference (the recipe fails on one). The layout build synthesized with its units kept as modules was also proved in parts (the top's logic with the units boxed, then each unit open), 1,808 s | `make pnr`, `make pnr-onu`, `make pnr-25g`, `make pnr-whole`, `make eq-hier` |
| Gate level, from X | one top-level test passes; control outputs known after reset | release 1.6.1: the synthesized and routed netlists of the whole layout build passed the random test of `test-top-layout` (63,146 checks each) and every control output was known after reset (9,363 checks each) | `make gate`, layout |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every cover bin | lines 98.3 % (3,146 of 3,202), branches 92.4 % (23,354 of 25,288); 248 of 248 cover bins hit, 7 more marked unreachable with a reason; 26 of 26 cover properties of the RTL hit; release 1.6.1. A deadline outcome on a port-direction that keeps the rate contract is an error of the scoreboard, not a bin. The table functions of the share module, which run only at elaboration, are kept out of coverage. The 25G build's data leaves out the AES pipeline, which is the same RTL in every build | `make coverage`, unit tests and smoke, smoke_masked, layout, onu and 25g in Verilator |
| Mutants | every one killed, at most two waived | 76 of 78 killed; m35 and m88 waived as equivalent, each by its eqy proofs (m88, a fault of the shared `aes_xtime`, on the unmasked round and, at the recombined shares, on the masked round), all three proofs run again on this RTL; release 1.6.1 | `make mutants`, `make mutant-proofs` |
| Formal proofs | pass | 16 of 16 jobs proved in `make formal`, release 1.6.1. The proofs of the masked S-box and its layers (`make formal-mask`) end undecided and were not run again (see known issues) | `make formal` |
| Link test, OLT and ONU back to back | every payload back unchanged or counted once as the model predicts; no keystream block repeats; derived keys and MICs agree at both ends | release 1.6.1, masked ONU against unmasked OLT, the ONU seeded before its first key command: 2 seeds pass in Verilator and in the simulator, with both ends' unicast keys derived from one session key (no data key written at either end), traffic through a switch onto a derived key, a MIC made at one end checked ok at the other and a flipped message bit refused there; the deliberate direction-bit bug on a copy of the RTL is caught | `make link`, smoke and onu |
| Murphi models | no error within 5 minutes | release 1.6: 5 runs, no error, the longest 96 s (5.7 million states); not run again, because the models are unchanged | `make model` |

The Murphi models model the OLT's 10G roles only.

## Known issues

Each line is a miss, a part not yet built or a weakness we know of.

- `make test-top-merge_reach` and `make test-25g-merge_reach` fail. They
  require the stated merge waits to be reached at the top level, and the
  largest transmit wait seen is 4 of 5 at 10G and 6 of 7 at 25G, with no
  transmit op ahead by age at 25G, because the key load's command must reach
  the merge exactly one cycle (two at 25G) after a repair, which the bus
  cannot see. They run outside CI. The merge unit test replays the worst
  sequence directly and reaches both waits, and merge_worst checks in CI
  that no wait passes its bound.
- No mutant row comes from `lve_mc_unit`, because no operator of the
  table's fixed list applies to its port selects. m93, a fault that keeps
  the masked core's input registers loaded after the round took them,
  changes no port value and is caught only by the core's assertion
  `input_once_a`.
- The session-key store keeps the last address of every macro at zero and
  reads it after each key read, so no key stays on a macro's outputs, and
  the key rows of that address sit in flops (4 rows in the default build,
  2 at 25G, 1 in the layout build). The RAM unit test does not run this
  mode. The management unit's tests and the wrapper's assertions cover it
  on the 128-row and 512-row stores only, and the top-level ECC test reaches
  a flop row through the backdoor on every store that has one.
- In `mc_keys` the zeroizing refusal of a key load cannot be reached through
  a derive, because a CMD write during a zeroize ends with PSLVERR, and an
  ONU out of range is tested only on the ONU build (the 7-bit field names no
  ONU past 127). `mc_access` checks a key load with the key registers not
  written against the testbench's own expectation, because the model's
  interface cannot reach that case.
- The injection mask of a key load is written twice, in the key store and
  in the session-key store.
- The transmit backlog of the 25G build (48 blocks for its 4 ports) rests on
  a cycle model of the keystream path (`dv/unit/ks_sched/admission.c`, `make
  bounds`) and on the simulations, not on a closed proof
  (doc/microarchitecture.rst, 25G build).
- On a transmit direction, after the sink has held TREADY low, the delay line
  drains one entry a cycle, including entries of dropped fragments, so the
  output can run a few cycles behind until a gap in the input. The
  specification states this as a departure from the plan.
- CI runs the top-level tests in the simulator on the default build and in
  Verilator on the smoke, layout, ONU and 25G builds. The 25G build runs 15
  of its tests there, and all of them in the simulator only outside CI
  (`make test-top-25g`). The default build runs in Verilator in `make load`,
  `make recovery` and `TB_TOOL=verilator`.
- The Murphi models were not changed for this release and leave out the
  management commands. The protocol model
  never runs US traffic and zeroize together, and checks liveness only
  without both. The pipeline model leaves out frame counts that go down
  after a switch, the broadcast context and a second ONU. Neither model
  includes the ONU's roles, the scrubber, repairs, poisoning or the merge's
  transmit age rule; those rules were checked by the unit and top-level tests
  and by the merge search `dv/unit/port_ctrl/merge_wait.c` (`make bounds`).
  The pipeline model clears the reuse guards' marks in the cycle of the key
  store's zeroize sweep, while the RTL clears them one cycle later, so that
  the fragment just ahead of a zeroize updates its mark first. The model was
  not changed for that rule, and the port control unit test and
  `zeroize_race` check it instead.
- No unit testbench holds the register unit's ECC block, so the disarm of
  error injection at an accepted zeroize CMD write is tested at the top level
  only (`inject_zeroize`).
- The specification gives the session-key scrub's pass length but not how
  long after a pass's last visit SK_PASSES counts it (about 8 cycles in the
  RTL).
- The synthesis timing gate reads the closing note and the clock warnings of
  synthesis by their text (tools/tools.mk). A new wording of those messages
  fails every gated target until the gate follows it.
- The management unit's testbench runs the smoke, ONU and 25G
  configurations, none with the default build's 1,024 session-key rows, so
  its cases, the scrub interval changes among them, do not run on that store.
- The burst test changes no frame length in the middle of a frame and
  combines no burst error with a header, descriptor or length fault on the
  same fragment.
- The CB generator has no unit testbench of its own. A 25G transmit CB
  generator runs inside the scheduler's unit bench, and the rest is tested
  at the top.
- The check stage and the repair's two empty merge cycles took block 0's
  transmit slack from 8 cycles to 4 in release 1.1. This release takes one
  cycle back in every build (5 at 10G), and the 25G build keeps 3 at its
  receive contract with the merge's transmit age rule
  (doc/microarchitecture.rst, 25G build).
- A scrub read or repair can wait up to 75 cycles for a merge cycle when
  software issues commands to one port at the bus's full rate with both
  lanes at their contract rate, so the specification states 80 cycles where
  the plan had 64. The unit test measured at most 13.
- The 16 check bits of each key row sit in flops beside the key macro, as
  planned, which adds about 4,100 registers per port (about 145,000 cells in
  the default build).
- The ONU build's top-level tests reach rows 0, 1, 256 and 257 through the
  testbench backdoor, and `ecc_poison` poisons the active slots of ONU 0 and
  of the broadcast context, but the ONU's `ecc_flips` runs only the backdoor
  cases that fit one context (the OLT rounds need six ONUs). The port
  control unit test poisons and repairs rows 0, 1, 256 and 257 of a one-ONU
  store.
- In the ONU load run the US transmit input offers less than line rate,
  because its bursts are separated by idle gaps. US TREADY was never low in
  that run, so the stretches of one-beat bursts did not meet backpressure
  there; the port control and intake unit tests cover that case.
- The link test checks the transmit outputs' timing only as no earlier than
  48 cycles, and runs only the 10G builds.
- The port control unit test reads key store internals by name, so a
  renamed signal there breaks the test's build, not its checks.
- The proofs that the masked S-box and its two layers compute their maps
  for every sharing and refresh value (`make formal-mask`) end undecided
  within their 900 s limit with every engine tried, so the target fails and
  runs outside CI. The S-box test takes every input value with random and
  with zero masks, and the non-completeness test checks every output share
  of both layers, but neither covers every sharing.
- The leakage test (`make leakage`, `make leakage-bugs`) runs outside CI,
  because on a loaded machine its runs take about nine minutes. The
  deliberate refresh bug leaks only on the probes of the S-box output
  shares, which are wires, and with a small margin: on this release's RTL
  2 points of the pipeline leak in both runs (|t| up to 6.8) and 11 of the
  core (|t| up to 13.6), because every stage B register adds a key share
  with its own entry mask. The leakage test cannot see a leak of the block
  XOR the key on a wire ahead of the input registers, which the cone check
  covers instead.
- The cone check covers the pipeline's recombination and the entry of the
  pipeline and the core from their ports. The core's result
  register XORs its round's share registers through a gate that a flop
  opens only in the last step; an assertion checks in simulation that the
  XOR tree sees zero at every other step, but no cone check or leakage
  probe covers that tree.
- Masking is first-order. Every pipeline and the core take the same random
  bits in a cycle, so two blocks that enter two pipelines in the same cycle
  have equal shares 1 to 3, which a second-order probe pair could combine.
  Out of reset the masks are known until software seeds the generator, and
  the self-test runs under them on public vectors.
- The masked round's stage B has little margin. On this release's RTL the
  synthesis estimate meets 533 MHz with 13 ps in the round unit, 5 ps in the
  masked core unit and 35 ps in the ONU build (`make mask-synth`, `make
  synth`), against 58 ps for the round unit in release 1.5, and a release
  1.5 timing of the same path with ideal clocks and wires (`make
  mask-stages`, not rerun) missed by 12 ps. The linear steps after layer 2
  can move behind the register if a layout misses there.
- CI misses its aim of ten minutes: `make ci` took 902 s on an idle
  machine of 8 cores and 2,041 s on another, where each Verilator build of
  a test configuration took about 490 s.
- The synthesis estimate of a whole build moves by up to about 100 ps with
  changes in other units. In release 1.6 one timing change took the 25G
  build from +70 to -25 ps on a path whose RTL had not changed, and
  this release's mends moved the default build from 105 to 74 ps and the 25G
  build from 152 to 113 ps.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `lve.f` (synthesis list, with the ONU build's wrapper `lve_top_onu`) and `lve_macros_sim.f` (simulation models of the ASAP7 macros) |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | the top-level testbench and its C reference model |
| `dv/link/` | the link test of an OLT and an ONU back to back |
| `dv/gate/` | the reset check of a netlist and the kit's cell models it reads |
| `dv/formal/`, `dv/murphi/`, `dv/mutants/` | proofs, protocol models and the mutant table |
| `doc/` | specification and notes |
| `syn/` | constraints, the layout build and its unit tops, the flow settings, hooks and layout check |
| `tools/` | the tool include and notes |
