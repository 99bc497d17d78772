Louver-ENC verification
=======================

We verify the engine against ``doc/interface.rst`` at two levels. A
class-based testbench in ``dv/tb/`` drives every port of a build, predicts each
output beat with the C reference model in ``dv/model/`` and checks the
registers and counters at the end. Unit testbenches in ``dv/unit/`` check one
unit each against their own references. Formal proofs, Murphi models and
mutants cover what simulation reaches poorly.

Reference model and scoreboard
------------------------------

The model is called once for every input beat the testbench sees accepted
(receive ahead of transmit in the same cycle, the order of the port merge) and for every
command before its CMD write. It returns the expected output beat and flags
that say whether the fragment starts, ends, is dropped, cut or encrypted, and
under which class.

On every beat the scoreboard checks:

* TDATA, TKEEP, TLAST and TUSER of each output beat against the model;
* the output cycle, which is ``t + 48`` on the receive direction and, on the
  transmit direction, the cycle given by a model of the delay line, read
  stage and output register stepped on the sampled TREADY;
* that a transmit beat held by the sink stays stable, and that no output beat
  appears that the model does not expect;
* that the outputs, every input TREADY and PREADY stay low in reset and for
  the two cycles after, and that a receive input's TREADY is high from then
  on.

At the end of each test every queue must be empty, and the scoreboard reads
both counters of every class and port-direction, IRQ_STATUS and the model's
rule violations. Every command result is compared with the model as it
comes.

The four rules are checked in every test:

#. No counter block is used twice under one key. The scoreboard keeps every
   keystream block that leaves the engine, for the whole run, and the model
   keeps a fingerprint of every block it encrypts. A block is stored under
   its first half in an associative array, with its second half as the
   value, so a block whose fragment ends after eight bytes still matches.
   The load test checks that the number of blocks kept equals the number the
   model encrypted.
#. A fragment provisioned as encrypted never leaves a transmit output in
   clear or under a retired key. The scoreboard checks it on DS in the OLT
   builds and on US in the ONU build. Its key_index must be 1 or 2, its
   payload must differ from the input, and the model counts any use of a
   retired key as a violation. An encrypted DS fragment of the ONU leaves
   decrypted, which the model predicts like any other beat.
#. Every input byte is sent once and in order or counted once, so the byte
   counters of a port-direction add up to its input bytes.
#. Every port recovers by the next frame start. After each injected fault
   the scoreboard probes the next fragment of that port-direction that the
   model passes clean and requires it to leave clean and correct, which is
   stronger than recovery at the next frame start.

Roles in the testbench
----------------------

The testbench takes the build's role from ``CFG.role`` and splits every
direction into its role and its line. The role decides the pacing and the
checks. A transmit input waits for TREADY, and its output is pulled by a
sink that may hold it. A receive input is paced by the line and never looks
at TREADY. The line decides the framing. Both lines carry a frame mark in
every frame, and US carries burst marks and the burst checks in both roles.
``lve_tb_top`` ties the receive output's TREADY high and asserts that it stays
high. The model is told the role with ``lve_model_set_role`` right after
``lve_model_init``, and it can hold two engines at once
(``lve_model_select``), which the link test uses.

In the ONU build the US framer sends bursts of owner 0 with up to four
fragments each, several bursts per frame, and idle gaps before bursts in most
tests. The DS framer is line-paced with frame marks only. In most tests 5 to
10 % of its fragments carry port IDs that the classifier does not hold, as
other ONUs' fragments do. A fault waiting for a fragment always goes to one
of the ONU's own port IDs. Every test sets the port-ID bit of RX_POLICY and
leaves that class out of IRQ_ENABLE, as ONU software would, and the second
phase of ``us_drop`` flags them instead.

Top-level tests
---------------

Each test is selected with ``+LVE_TEST`` and runs at the seeds of
``dv/tb/test.mk`` in the simulator (``make test-top-NAME``) or, with
``TB_TOOL=verilator``, in Verilator. The last column names the coverage builds
in which it also runs in Verilator, at the first of its seeds.

================  ===========================================================  ========
test              stimulus and own checks                                      coverage
================  ===========================================================  ========
smoke             random traffic on the smoke build                            smoke
random            random traffic and policy, fragments up to 1,400 bytes, two  both
                  rounds of key switches on every context
layout            the random test on the layout build                          no
latency           no backpressure, every beat leaves at exactly 48 cycles,     both
                  with the scrubber at interval 1 and repairs forced by
                  single flips
backpressure      long, then short sink holds, no deadline miss                both
errors            every fault kind, refused commands, restart, zeroize, APB    both
                  errors and the interrupt
reset             reset under traffic, traffic and an access right after it    both
load              line rate on every port-direction, pipeline counters, with   both
                  the scrubber at interval 1 and repairs forced by single
                  flips
hold_short        1 to 8 byte fragments under long holds                       layout
commands          reads, modifies and refused key loads under full traffic     layout
throughput        1,024-byte DS fragments with no TREADY stall                 layout
contract          US beats every cycle, drops and cuts for the contract        both
lost_mark         lost frame marks and the skip-candidate confirmation, a      both
                  frame error after every lost mark
recovery          random faults, each followed by a probe that must pass       both
us_drop           header, key and reuse faults on the US of even ports,        both
                  dropped by policy and then flagged, each fault counted in
                  its class and the counters checked after each policy
table_full        one port's classifier filled to its 2,056 entries under      smoke
                  traffic, refused inserts, every entry read back, deletes
                  and inserts until full again
bursts            US fragments outside their burst window, of another ONU or   both
                  the broadcast port ID, in truncated, overlapping and over-
                  long bursts, with the burst class flagged in one half and
                  dropped in the other. The model's US counters must match
                  the framer's own count of every class. Every kind of
                  burst must be seen, and one confirmed frame of every US
                  port in each half opens with a fragment before its first
                  burst mark, so every seed and tool reaches that kind.
ecc_flips         single and double flips in both halves of unicast and        both
                  broadcast rows, by the backdoor and by ECC_INJECT, under
                  random traffic, with the key class flagged in one round and
                  dropped in the other. Injection of equal positions, of
                  positions above 143 and before a refused load. Counts,
                  ECC_LAST and IRQ_STATUS bits 14 and 15 at each settle point
ecc_poison        an active unicast slot and the broadcast slot of every port  both
                  poisoned, a load into each refused as in use, recovery by a
                  switch and a load of the old slot after grace. Then a
                  switch target poisoned before its frame, an announcement
                  onto it refused as empty, a load into it accepted, and
                  traffic under that key after F
ecc_zeroize       a zeroize late in a scrub pass with flips outstanding,       layout
                  after which the next pass takes at least 257 N cycles. A
                  zeroize with injection armed disarms it and the next load
                  is clean, and a zeroize of another port leaves it armed
ecc_repair        16 loads of slot B at swept delays after the corrected       layout
                  scrub read of the row before it, so that they land before,
                  between and after the scrub read of their own row and its
                  repair. Every raced key must then carry clean traffic
ecc_idle_load     every context of every port switched twice with the          layout
                  scrubber at interval 1 and then 0, each load made while the
                  port's lanes are held. Every loaded key must carry clean
                  traffic after its switch
ecc_scrub_rate    line rate on every port-direction, each port's scrub pass    layout
                  at intervals 16 and 1 between 257 max(N, 7) and
                  258 (max(N, 7) + 80) cycles, no deadline miss
max_frame         frames of 524,280 bytes with fragments and bursts at their   smoke,
                  limits, an 8-byte fragment at offset 524,272, a replay of    layout
                  those frames refused by the reuse rule, and an offset past
                  the frame end
rx_dense          8-byte receive fragments at the contract rate on every       layout
                  port, with transmit at its own rate, no contract error and
                  no deadline miss
merge_worst       one port: receive fragments of 8 bytes back to back, the     layout
                  transmit port at a beat a cycle in two-beat fragments, key
                  loads into slot B as fast as the bus allows and repairs
                  forced by backdoor flips at random times, no deadline miss,
                  the largest merge waits measured by a probe and never past
                  5 and 2 cycles (7 and 3 at 25G)
error_run         runs of 12 to 64 two-beat header or descriptor errors on a   25G, ONU
                  transmit port at a beat a cycle, and 16 descriptor errors
                  after a lost frame mark, each run followed by an encrypted
                  fragment that must leave at 48 cycles, counted under class
                  none
long_error        on both directions, a frame error and a length fault of      25G, ONU
                  16,384 taken bytes, and header and descriptor errors of
                  16,800 to 33,600 bytes, every class counted as worked out
                  in the test
zeroize_race      a zeroize CMD write from 3 cycles before to 8 cycles after   layout,
                  a keyed 8-byte fragment on DS, on US or on both. Each        25G, ONU
                  fragment leaves encrypted or is a key error, with its
                  counters, and the zeroize ends within 264 cycles (10 on the
                  ONU)
scrub_interval    ECC_CTRL.interval written 0 to 15 cycles before a session-   ONU
                  key pass ends and at random moments, with both scrubs
                  running. The first pass that begins after a write takes
                  exactly rows x max(N, 4) cycles, and both scrubs settle
inject_zeroize    ECC_INJECT armed 2 to 8 cycles after an accepted zeroize     layout,
                  CMD write, for a key load and for a session-key load. [31]   25G, ONU
                  reads 1 once the zeroize is done, and the next load is
                  flipped as armed
================  ===========================================================  ========

``merge_reach`` (``make test-top-merge_reach`` and ``test-25g-merge_reach``,
outside CI) is merge_worst that also requires the stated transmit wait, and
at 25G a transmit op ahead by age, to be reached. It fails today: the largest
transmit wait seen is 4 of 5 at 10G and 6 of 7 at 25G, with no op ahead by
age. A replay of the merge search's sequences shows that those waits need the
key load's command to reach the merge exactly one cycle (two at 25G) after
the repair, which the bus cannot see. The merge unit test (``make
test-port_merge``) compares the merge with a model that keeps full push
cycles and replays the search's worst sequence directly, and it reaches 5 at
10G and 7 at 25G. ``make bounds`` runs the merge search and the admission
model at their documented settings, fails on any bound passed, and checks
that the replayed sequences are still the search's. It also requires the
admission model to find misses when the decision of a fragment taken as
received waits for the next record's tick.

``make load`` and ``make recovery`` run the load and recovery tests at length
outside CI, in Verilator on the default build, or in the simulator with
``TB_TOOL=sim``. ``make load-onu`` and ``make recovery-onu`` run them on the
ONU build.

``bcast_rekeys`` runs on the default and ONU builds. Each rekey loads the
broadcast slot that DS does not use, announces a switch two frames ahead and
waits for clean broadcast traffic under the new key, three times in a row,
with every result checked against the model. The next rekey loads the
retired slot once the receive grace window has closed. The US half of each
switch can only be taken by US frame marks, because broadcast traffic runs
on DS only.

25G build tests
---------------

The 25G build (``dv/tb/tb_25g.f``, DUT ``lve_top_25g``) runs every top-level
test (``make test-25g-NAME``, or ``make test-top-25g`` for all) with 16-byte
beats. The transmit framers push up to a beat a cycle. The receive framers
are paced by the window contract of the specification, a quarter of their
fragments get realigned tails that bring two beats a cycle apart, and
``rx_dense`` and parts of the load run send 8-byte fragments at the
contract's densest spacing. ``lve_tb_line_check`` asserts the window bound and
the two-cycle start spacing on every 25G receive input, except the port of
the ``contract`` test. CI runs random, errors, us_drop, bcast_rekeys, bursts,
backpressure, ecc_flips, load, reset, latency, throughput, max_frame,
rx_dense, merge_worst, lost_mark, error_run, long_error, zeroize_race and
inject_zeroize in Verilator on the shipped 25G build
(``coverage-25g``), with the AES pipeline left out of the coverage data.

``make load-25g`` runs all 8 port-directions at line rate on 16-byte
fragments over one million cycles, with stretches where all four transmit
inputs start long fragments together after an idle gap, stretches of 8-byte
receive fragments at the contract rate on every port and long receive
fragments with realigned tails. It reports the share of line rate offered
and carried on every port-direction, the occupancy of each pipeline and the
blocks recorded for the reuse rule. ``make recovery-25g`` is the recovery
test with 10,000 faults.

ONU build tests
---------------

The ONU build (``dv/tb/tb_onu.f``, DUT ``lve_top_onu``) runs the tests of
``TB_ONU_TESTS`` with ``make test-onu-NAME`` or ``make test-top-onu`` in the
simulator, and in Verilator as the coverage build ``onu``. The tests are the
OLT ones, parameterised by role. ``smoke``, ``random``, ``recovery``,
``contract``, ``lost_mark`` and ``us_drop`` run as on the OLT with the
directions swapped (receive is DS).

============  ==========================================================================
test          on the ONU build
============  ==========================================================================
latency       every beat at exactly 48 cycles in both directions, no held beat, US
              bursts after idle gaps of up to 200 cycles
backpressure  long and short holds of the US output inside bursts
errors        every fault kind, with the key index faults on DS; refused commands
              around a switch and its grace window, and bad argument for ONUs 1, 2,
              100 and 127; restart, zeroize, APB errors and the interrupt
reset         reset in mid-traffic; a DS beat in the first cycle is ignored and one in
              the sixth is counted under init; the US beat is held off by TREADY,
              and an access follows in the first cycle after reset
load          both directions at line rate on 16-byte fragments; US bursts separated
              by up to 24 idle line words, and in 10 % of them a stretch of 16 to 64
              one-beat bursts at a packet every two cycles; no DS contract error, no
              deadline miss, every block recorded for rule 1
bursts        every burst fault kind on US, all dropped; every second foreign burst
              is owned by another ONU (1 to 127), and the others carry a broadcast
              or unknown port ID
ecc_flips     injected single flips in the idle slots of ONU 0 and of the broadcast
              context, followed by a switch to them, and an injected double flip in
              an idle slot, which the scrubber poisons. Before them, backdoor single
              flips in both active rows, and in every second round a split pair in
              the active broadcast row. The OLT rounds need six ONUs and do not run
ecc_poison    as on the OLT, with ONU 0 as both the poisoned context and the switch
              target, whose old slot has taken a load after grace
bcast_rekeys  three broadcast rekeys in a row, as on the OLT
============  ==========================================================================

The ONU build has the key store backdoor on its rows 0, 1, 256 and 257, so
``latency`` and ``load`` force repairs by single flips there as on the OLT,
and ``ecc_poison`` poisons the active slots of ONU 0 and of the broadcast
context.

``table_full`` inserts random port IDs on one port until all 2,056 entries are
taken, which needs 3,000 to 4,000 inserts, and then reads back every entry.
With the reads, deletes and refused inserts it issues about 7,500 commands and
runs for about 130,000 cycles. That takes at most about a minute on the
default build in the simulator, and about 20 seconds on the smoke build in
Verilator. The model decides every result, and the test requires table-full
results both before and after the deletes.

``make ecc_long`` runs ``ecc_flips`` for twelve rounds at two more seeds, in
Verilator on the default build unless ``TB_TOOL=sim`` is given. Each seed
runs about 207,000 cycles and took 130 to 150 s.

The six key store tests take about 65 s together in the simulator on the
default build, and about 90 s of Verilator time in the coverage builds at
``+CYCLES=20000``, where the settle points and the racing loads set their
length more than the cycle count does.

In ``lost_mark`` the frame before each lost mark carries only short fragments
near offset 0. The lost frame keeps the fragment end of that frame, so its
first fragment fails the descriptor check and the later ones reach the frame
check. The test requires a frame error for every lost mark.

Key derivation and message integrity tests
------------------------------------------

The management commands have seven top-level tests of their own
(``dv/tb/lve_tb_mc_pkg.sv``). They run in the simulator on every build
(``make test-top-NAME``, ``test-onu-NAME``, ``test-25g-NAME``) and in the
Verilator coverage builds. Results, MICs, counts and interrupt bits come from
the model, and the testbench also checks each against its own AES-CMAC
(checked on the RFC 4493 examples) and its own record of the session rows, so
a slip of the model shows as a disagreement.

==========  ===================================================================
test        stimulus and own checks
==========  ===================================================================
mc_keys     session-key load and derive into slots A and B, with the key
            load's refusals reached through a derive (in use, pending,
            grace), traffic under derived keys, a switch onto a derived key
            with traffic across it, a derive with no session key, and a
            broadcast context or an absent ONU or port as bad argument
mc_mic      MIC generate and check at lengths from 0 to 2,048 bytes, both
            MIC lengths and directions, a one-bit mismatch in the message,
            the MIC, the direction and the length, MIC_FAILS and
            IRQ_STATUS[16], buffer and MIC0 accesses during a message command
mc_access   non-secure and unprivileged accesses to every new register, the
            buffer and opcodes 5 to 11, a non-secure rewrite of each argument
            before a secure CMD write, and key loads and session-key loads
            with the key registers not all written
mc_zeroize  a zeroize under traffic followed by a derive (no session key), and
            zeroize CMD writes at several points of a MIC command (aborted,
            then the zeroize completes)
mc_reset    a reset in the middle of a derive and of a MIC, an access in the
            first cycle after the reset ends, and every session key gone after
            it
mc_ecc      single and double flips in session rows through the backdoor,
            found by a command or by the scrub, SK_CORR, SK_UNCORR, SK_LAST,
            SK_PASSES and IRQ bits 14 and 15 against the model's bounds, the
            length of a scrub pass, and an ECC_INJECT[28] armed load
mc_timing   a derive against a key load of the same slot, and MICs of 48 and
            2,048 bytes, with the fragment path idle and at full load
==========  ===================================================================

The backdoor reaches the session rows at
``dut.u_mc_unit.u_sk_store.u_ram`` (the macros' arrays, or the flop row of the
ONU build) and is compiled in by ``+define+LVE_TB_SK_BACKDOOR`` in the file
lists. The existing tests write KEY0 to KEY3 and the CMD writes of opcodes 5
to 11 as secure privileged accesses, and every key load writes all four key
registers.

The management crypto unit has a testbench of its own (``dv/unit/mc``,
``make test-mc`` at the smoke configuration with 128 session rows in macros,
``make test-mc_onu`` at the ONU's one row in flops). Expected keys and MICs
come from the model over DPI-C. It runs every message length of the plan (0,
1, 15, 16, 17, 48, 2,047 and 2,048) with both MIC lengths and directions, a
one-bit mismatch in each of message, MIC, direction and length, back-to-back
commands, single and double flips found first by a command and first by the
scrub, a session-key load, a zeroize and a derive requested in each cycle of
a scrub step that repairs their row, ECC_CTRL interval changes around the
end of a scrub pass and at random moments (each following pass checked as a
whole pass at the old or the new interval, or one mixed pass), a zeroize
aborting a MIC at several points, a reset in the middle of a load, and the self-test with the buffer
cleared. It measures each command's cycles against the specification's
budgets less the register block's 2 cycles. ``make test-mc-k2fault`` builds
the same testbench on a copy of the RTL in which the line that doubles K1
into K2 is replaced, and passes only if the self-test fails there. This is a
deliberate test bug on a copy, never a switch in the product.

Link test
---------

The link test in ``dv/link/`` places the smoke build (OLT) and the ONU build
back to back in one testbench. A line model pulls each transmit output at
line rate, one word every 3.41 cycles, and keeps a free word slot before each
fragment for its header. It drives each beat onto the far end's receive
input in the next cycle, with the output's descriptor carrying the key index
used and err cleared. The ONU's burst marks reach the OLT with owner 5, the
ONU's index in the OLT's burst map. Each engine has its own instance of the
model, and every output beat of both engines is compared with it, with
receive outputs at exactly ``t + 48`` and transmit outputs no earlier.

A run covers 42 frames of 1,400 cycles. DS carries fragments of ONU 5, of the
broadcast context and of ONU 3, which the ONU drops as port-ID errors. US
carries the ONU's fragments in up to three bursts a frame, each after an idle
gap on the line. Both engines get the same keys, and every announcement is
made four frames ahead of the newer frame count, so that both ends accept
it. The run makes three unicast switches and three broadcast rekeys in a
row, restarts both framers four frames back, and switches the unicast key
once more. Every command result of both engines is compared with the model.

A run passes when every fragment comes back unchanged at the far end or is
dropped once, by one engine, in the class the model gives. Both engines'
counters, read over APB, must equal the model's, and no keystream block may
repeat on the line. The line model takes the keystream of every encrypted
block on both directions (line data XOR the builder's plaintext) and keeps it
for the whole run. Both ends come from the same RTL, so this check is what
catches a fault common to both. It must find at least one block, and the run
must show frame and reuse errors on both transmit directions after the
restart.

``make test-link`` runs seeds 1 and 2 in Verilator, each checking about 5,100
keystream blocks. ``make test-link-dirbug`` builds a copy of ``rtl/`` whose CB
generators put DIR_DS into every counter block, a deliberate test bug listed
in ``dv/link/README.rst``. The copy is built without assertions, because the
CB generator asserts its own direction bit. The target passes only if the
link test fails on the copy with a keystream repeat, and it did (214 repeats
in the run of seed 1). ``make test-link-sim`` runs seeds 1 and 2 in the
simulator, about 3 s each.

Key store faults
----------------

Faults reach the stored key rows in two ways. ECC_INJECT flips positions of
the row that a key load writes, and a backdoor in ``lve_tb_top`` inverts
positions of any stored row. The backdoor is a testbench process in a
generate loop over the ports. The environment's ``key_flip`` task names a
port, a row and up to two positions, and the flip lands at the next falling
clock edge, between two RAM accesses. The model hears of it through
``lve_model_key_flip`` at the rising edge after. The netlist build has no
backdoor. In the ONU build the key store is
``dut.u_top.g_port[p].u_port_ctrl.u_key_store``, the key columns of rows 0
and 1 are held in ``u_key_ram.g_flops.mem_q[r]``, and the check columns and
broadcast rows are named as below. A flip into a row that the build does not
hold stops the run.

=========  ==========  ===============================================================================
rows       positions   hierarchical name under ``dut.g_port[p].u_port_ctrl.u_key_store``
=========  ==========  ===============================================================================
0 to 255   0 to 127    ``u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem[r]``
0 to 255   128 to 143  ``u_check_ram.g_flops.mem_q[r]``, bit ``b - 128``
256, 257   0 to 143    ``bcast_code_q[r - 256]``
=========  ==========  ===============================================================================

The tests keep to these rules, so that the model's bounds apply:

* A flip goes only into a row that the model holds without a flip since its
  last write or settle point. No repair of that row can then be pending.
* All flips of one row are made in one call, so they land in one cycle.
* Before a flip into a row that traffic reads, the port's traffic is held
  for 20 cycles, as before a command, so that no fragment is decided in the
  window where its order against the flip is free. The latency and load
  tests place only single flips and do not hold traffic, because a single
  flip changes no output and only the counts, which the model bounds.
* A slot with two flips in a half reaches a settle point before any command
  names it and before a zeroize of its port. The model counts every command
  judged while a poisoning was still open, and every test fails if there is
  one.

At a settle point the test waits until SCRUB_PASSES of each port has moved
on by two, within ``3 * 258 * (N + 128)`` cycles, and then calls
``lve_model_ecc_settle``. ECC_CORR must lie within the model's bounds,
ECC_UNCORR must equal the model's count, ECC_LAST must show an event the
model allows and IRQ_STATUS bits 14 and 15 must include the bits the model
requires and no bit it does not allow. Between settle points ECC_LAST is
read while the settle waits, and a recorded value is checked the same way.
An empty ECC_LAST is judged only at a settle point, because the model counts
a fragment's event at its first beat, up to 16 cycles before the engine
reads the key. The final checks of every top-level test compare the counts
and ECC_LAST of every port, mask the key store interrupt bits that the model
allows but does not require, and require no ambiguous command.

Verilator builds
----------------

Verilator compiles one binary per configuration, and every test on it runs
from that binary with its own ``+LVE_TEST`` and seed. The default build
(``build/tb/verilator-default``) serves ``make load``, ``make recovery`` and
``make test-top-NAME TB_TOOL=verilator``, and the ONU build
(``build/tb/verilator-onu``) serves ``make load-onu``, ``make recovery-onu`` and
``make test-onu-NAME TB_TOOL=verilator``. The smoke, layout and ONU coverage
builds (``build/tb/coverage-smoke``, ``-layout``, ``-onu`` and ``-25g``) serve
the top-level runs of ``make coverage``, which CI runs. CI does not build the
default configuration in Verilator, because of its build time.

Every build keeps ``--assert``. To cut the build time we use:

* ``-j NPROC``, which converts the design on NPROC threads and compiles the
  grouped C++ output in NPROC jobs;
* ``-O1`` for the code that is evaluated every cycle and ``-O2`` for the
  Verilator runtime, given through OPT_FAST and OPT_GLOBAL, while the
  constructors and initial code stay at ``-O0``. An ``-O`` level in
  ``-CFLAGS`` would also reach that slow code.

The times below were measured with NPROC=3 on a shared 8-core machine at a
load average between 7 and 20, so they are upper bounds. Run times are for
one test at its first seed.

========  ================================  ==========  ====================================
build     configuration                     build time  run time per test
========  ================================  ==========  ====================================
default   8 ports, 4 pipelines              592 s       latency 6 s, the other tests of
                                                        ``test-top`` 10 to 24 s, load
                                                        (1,000,000 cycles) 478 s, recovery
                                                        (10,000 faults) 307 s
layout    2 ports, 2 pipelines, coverage    185 s       1 to 9 s at 20,000 cycles
smoke     1 port, 1 pipeline, coverage      109 s       1 to 6 s at 20,000 cycles
onu       ONU build, coverage               167 to      2 to 8 s at 20,000 cycles
                                            321 s
25g       25G build                         466 to      load (1,000,000 cycles) 1,368 s,
                                            618 s       recovery 1,296 s
25g       25G build, coverage, AES left     1,083 s     13 to 43 s at 20,000 cycles
          out of the coverage data
========  ================================  ==========  ====================================

The 25G builds' times were taken at a load average of 13 to 25 while the
other builds, syntheses and layouts shared the machine. In the simulator the
25G load and recovery runs took 142 s and 138 s, so ``TB_LONG_TOOL=sim`` is
the quicker way to run them.

On this release's RTL, with NPROC=4 and a load average of about 10, the
default build took 244 s, and its latency, load and recovery runs 6 s, 477 s
and 280 s. The ONU build (not for coverage) took 95 s with NPROC=2, and its
load and recovery runs 58 s and 217 s. The ONU coverage build's times were
taken with NPROC=2 at a load average of 15 to 25.

The optimization levels matter most. With ``-O2`` in ``-CFLAGS`` the layout
coverage build took 372 s, against 160 s with the levels above, both at a
load average of about 6.

Most of the default build's time is the C++ compile (442 s), and the rest is
Verilator's own conversion (138 s). The compile is close to its limit at
three jobs, because the three groups of per-cycle code take about five
minutes each and run side by side. In the simulator the load and recovery
runs took 126 s and 190 s, and we keep them there as a second opinion
(``TB_TOOL=sim``).

The statistics unit test had the longest unit build. Verilator copies a task
with delays, and every task that it calls, into each caller. The testbench
called its per-cycle task from nine places, so one coroutine grew to about
114,000 lines in a 9.3 MB C++ file that one compiler process took more than
eight minutes on. The testbench now runs every phase through one call of
that task, which leaves a 2.6 MB file. With NPROC=2 on the shared machine the
build took 1,122 s before and 80 s after, both run side by side at a load
average of about 18. We kept Verilator's default optimization level for the
unit tests. At ``-O0`` the largest file compiled in 88 s instead of 141 s,
but a seed ran 44 s instead of 6 s.

``.ci/run`` on a clean clone with an empty HOME took 905 s for release
1.6.1 on an idle machine of 8 cores: ``make ci`` 902 s, test 882 s (254
results), coverage 902 s, link 357 s, formal 354 s, lint 167 s, mutants
45 s and elab 27 s, side by side. A second clean clone of the same commit
passed on another machine of 8 cores: ``make ci`` 2,041 s, test 2,016 s
(254 results), coverage 2,040 s, link 856 s, formal 787 s, lint 397 s,
mutants 115 s and elab 62 s. It took 1,167 s for release
1.6 on an idle machine of 8 cores, the first idle measurement since release
1.2: ``make ci`` 1,162 s, test 1,161 s (240 results), coverage 1,162 s,
link 519 s, formal 478 s, lint 267 s, mutants 71 s and elab 44 s, side by
side, and the packages' install the rest. ``make ci`` on an earlier commit
of release 1.6, at a load average of about 30 from layouts and syntheses,
took 3,827 s. It took 1,171 s for release
1.5 while a layout and a synthesis shared the machine: test 1,168 s (240
results), coverage 1,159 s, formal 445 s, link 513 s, lint 239 s, mutants
54 s and elab 37 s, side by side. ``make ci`` runs its
seven steps side by side. Release 1.4 took 1,694 s while layout, synthesis
and gate-level runs shared the machine at a load average of about 15 to 30.
The masked builds add little: each masked S-box term is one table lookup in
Verilator, the ONU test build converts in about 3 minutes, and its tests
run a few seconds each. Release 1.3's run took 1,661 s while its long
runs, syntheses and layouts shared the machine at a load average of about
20. Release 1.2 took 1,651 s with NPROC left at the core
count (8) on an otherwise idle machine, and 1,380 s before the
ONU build's poisoning test and the link test's simulator runs were added. Release 1.1 took 2,238 s
while other runs shared the machine, and the release before key store
protection 828 s.

Unit tests
----------

Every unit test in ``dv/unit/`` runs at its seeds in the simulator and in
Verilator (``make test``): ``lve_ram`` and ``lve_fifo``, the AES S-box and
pipeline against FIPS-197 and OpenSSL, the classifier, ``lve_combine``,
``lve_err_stats``, ``lve_intake``, ``lve_ks_sched``, ``lve_port_ctrl`` and the
self-test.

Some cases of these benches target one rule each:

* the scheduler bench, whose 25G transmit CB generator takes every tick in
  the cycle after it is queued, starts a run of twelve two-beat header or
  descriptor errors before every hundredth fragment, followed by an
  encrypted fragment whose block 0 must be on time;
* the combine and statistics benches send fragments of 16,384 taken bytes
  with a length or frame fault and error fragments of 16,800 to 33,600
  bytes, and the statistics bench one of 524,280, and compare whole byte
  counts;
* the port control bench merges a zeroize 0 to 5 cycles after keyed
  fragments of both directions, with the reuse guards' assertions on and a
  monitor of their mark writes, and arms error injection 1 to 4 cycles after
  a zeroize, which must then flip the next load.

``dv/unit/ecc`` (``make test-ecc``) runs the encoder and the decoder against a
model of the code written from the microarchitecture notes, with a second
decoder that reads the corrected word again. Each run sweeps every single flip
for six keys and rows (zero, all ones, 0101..., random; rows 0, 1, 170, 255,
256, 257), every pair of flips for one key, every ordered pair of rows, and
20,000 random reads that include random words, three flips in one half and a
flip under another row. Flipped reads are judged by counting flips per half,
other words by the model's syndrome and parity. The properties of the proof
``dv/formal/ecc.sby`` run beside it as concurrent assertions.

The top-level tests fail on a deadline outcome while the rate contract holds.
The scoreboard fails on an output beat with class deadline and on a nonzero
deadline counter of every port-direction that keeps the contract, so class
deadline has no cover bin. Deadline misses themselves are covered by unit
tests. The combine test delivers
some keystream blocks late in both directions and, in US, discards some. It
checks the null terminator with class deadline, the drop of a fragment whose
first block is missing and the statistics event, and fails if no fragment of a
direction missed its deadline. The scheduler test requires every late US
request to be discarded.

Proofs, models and mutants
--------------------------

The formal proofs are listed with their assumptions in
``dv/formal/README.rst``. The two Murphi models and what they leave out are
described under "Protocol models" in ``doc/microarchitecture.rst``. The
mutant table and how it is drawn are in ``dv/mutants/README.rst``.
Key derivation and message integrity add three proof jobs:

============  =============================================  ============  ===================  ========
job           property                                       engine        depth                CPU time
============  =============================================  ============  ===================  ========
sk_ecc        the six code properties of the key store over  abc pdr       unbounded (no        210 s
              every 10-bit row with the session-key row                    state)
              maps, and full rank of the 14 x 10 map
mc_bound      every command of the CMAC sequencer ends       smtbmc yices  k-induction, k = 4   4 s
              within its bound, 128 ONUs
mc_bound_onu  the same with the ONU build's one ONU          smtbmc yices  k-induction, k = 4   4 s
============  =============================================  ============  ===================  ========

``sk_ecc`` has free inputs only. The command bound harness holds the
sequencer and the core as the unit connects them, proves every opcode and
every length up to 2,048 bytes without a deep bounded run, and leaves out the
session-key store and the message buffer. It assumes that a request comes
only after the self-test and while the unit is idle, or is a zeroize during a
message command, that no message is longer than 2,048 bytes, and that the
store answers within its own timing (the first request taken within 4
cycles, a read answered 2 to 4 cycles after it is taken, a write 2 to 3, a
zeroize within ONUs + 2). The store's own assertions check these bounds in
every simulation, and the unit testbench runs the bound as
``command_bound_a`` at each of its seeds.

The bound of the self-test and buffer clear out of reset has two jobs of its
own. ``mc_selftest`` and ``mc_selftest_onu`` prove that the unit's self-test
done rises by cycle 257 after reset and stays high, with the unmasked core
and with the masked core of the ONU build (smtbmc yices, k-induction with
k = 2). The harness states where every register is at cycle t (block n of
the self-test from cycle 22n, clear row t in cycle t), and a bounded run of
a copy with the bound at 256 fails at step 258. The unit testbench binds the
same check into the unit.

The mutant table holds 78 one-line faults, each with the test that must
catch it. In release 1.6 the AES round functions moved into the package,
the row state of the session-key store was rewritten, and the switch and
keystream schedulers' compares were restructured for timing. m75 and m61
left with their lines and were drawn again from the new lines of their
files as m95 and m96. m80 and m88 followed their lines into
``lve_pkg.sv``, and ten other rows moved to new line numbers. The last
run killed 76 rows and waived two equivalent mutants: m35, which ``make
mutant-proofs`` proves with eqy outside CI, and m88, which sets bit 0 of
every ``xtime`` result. Each byte of the unmasked MixColumns XORs two of
them, so the bits cancel (``dv/mutants/m88.eqy``). The masked MixColumns
takes one for each byte of each share, and the four bits cancel when the
shares are recombined (``dv/mutants/m88_mask.eqy``, which proves the
masked round's recombined state and key, valid and tag equal with the
S-boxes as black boxes). The m35 proof is sequential, because the two
designs agree only in states reachable from reset.

Four rows cover the masked datapaths, which had none. m91 comes from the
masked pipeline and names ``aes_mask_pipe``, and m92 to m94 come from the
masked branch of the iterative core and name ``mc_onu``, the unit bench of
the masked ONU build. Both sources have few candidate lines, and
``lve_mc_unit.sv`` has none, because no operator of the table applies to its
port multiplexers. All four rows were killed at their first run. m93 keeps
the input registers loaded after the round has taken them. It changes no
value at any port, so only the core's assertion ``input_once_a`` catches it.

Masked builds
-------------

Masking changes no value at any port, so every top-level test of the ONU
build and of the masked smoke build checks the masked datapath against the
model as it checks an unmasked one. What the ports cannot show (that the
shares are there, that no share function sees its own share, and that no
register leaks at first order) is checked by the unit tests below, by the
cone check of the synthesized units (``make cone``, described under
"Synthesis of the masked units" in ``doc/microarchitecture.rst``) and by the
leakage test.

The cone check also covers the entry of the masked pipeline and of the masked
management core, where the block and the key must be split apart. In the
netlists of both units, no register data pin, asynchronous pin or output port
may have both a key input bit and a block input bit among the start points of
its fan-in cone. Every net reaches one of these endpoints, so no net then
carries the first AddRoundKey in clear. The check fails unless all 128 key
bits and all 128 block bits start some cone, so that a query that traced
nothing cannot pass. ``make cone-bug`` runs it on a copy of the RTL with a
deliberate test bug that adds the key to the block before the split, and
must find the violation in both units.

Unit tests of the masked units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ===================================================================
test                       checks
=========================  ===================================================================
``mask_sbox``              all 256 inputs with 8 random splits and random refresh, then with
                           zero masks and zero refresh, against the reference S-box, and clear
``mask_complete``          per layer and output share, 2,000 trials that change only the share
                           it must not see, which must leave it unchanged and move the others,
                           and both layers against ``x^26`` and ``x^49``
``mask_round``             against ``lve_aes_round`` cycle by cycle, 3,000 cycles with random
                           shares and refresh and 1,000 with zero masks, with random clear
``mask_complete_bug``      ``mask_complete`` on a copy of the RTL in which output share 0 takes
                           input share 0; it must report exactly that share
=========================  ===================================================================

Further masked unit tests:

=================  ===================================================================
test               checks
=================  ===================================================================
``aes_mask_pipe``  the masked pipeline against OpenSSL and against ``lve_aes_pipe``
                   run beside it on the same inputs, valid, block and tag every cycle,
                   with random masks every cycle (seeds 1 to 3) and with the mask input
                   held at zero (seed 4)
``mc_onu``         the management unit with its masked core, masks random (seeds 1
                   and 2) and held at zero (seed 3)
``mc_25g``         the 25G configuration of the management unit, whose session rows
                   span two macro rows, so the backdoor reaches rows past the first
``rng``            the generator against a bit-serial Trivium model in C, itself
                   checked against five published eSTREAM Trivium vectors: the stream
                   out of reset, seeds at gaps of 1 to 19 cycles, reseeds during a
                   warm-up, resets in and around a warm-up, every cycle compared
``leak_self``      the leakage statistics on a small module of the test's own
=================  ===================================================================

Seeding tests
~~~~~~~~~~~~~

A masked build refuses key loads, session-key loads and derives until its
generator has been seeded, so every top-level test seeds it first. When the
engine is ready, ``wait_ready`` writes SEED0 to SEED3 as secure privileged
accesses and reads STATUS until bit 5 is set, which must happen within 24
cycles of the SEED3 write's access phase. The seed words come from a
generator of the testbench's own, seeded from the run's seed, so that the
random stream of a test is the same on a masked and an unmasked build. A test
that checks the refusals turns this off (``env.auto_seed``).

The model holds the seeding state (``lve_model_seeded``,
``lve_model_seed_warm``). It judges every SEED access through
``lve_model_access``, which gives the PSLVERR the engine must give, and
refuses opcodes 5, 8 and 9 with not seeded until the testbench tells it that
a warm-up has ended. The APB driver passes SEED writes to the model only
through the seed tasks, so each is judged before it is made.

The seeding tests run on the ONU build and on the masked smoke build
(``dv/tb/tb_smoke_masked.f``, DUT ``lve_top_smoke_masked``), and
``seed_access`` also runs on the smoke build, where it checks the unmasked
rules.

==============  ===============================================================
test            stimulus and own checks
==============  ===============================================================
seed_refusals   before any seed and under traffic: key loads of every context,
                a key load with ECC_INJECT armed (still armed after it), a key
                load of an absent port, session-key loads with a broadcast
                target or a key register unwritten, a session-key load and a
                derive, all ending with not seeded (MC_RESULT shows 19 for the
                last two); an announce onto the refused slot ends with empty,
                a MIC generate and check with no session key, transmit
                fragments end in class key; a read and a zeroize end as usual;
                after the seed the same commands succeed and traffic runs
                under a derived key
seed_partial    after each of three resets, SEED3 with one of SEED0 to SEED2
                not written (PSLVERR, STATUS[5] clear 32 cycles later, a key
                load refused), then the missing word and SEED3, which take;
                once seeded, the same for each word (a key load succeeds after
                the refused SEED3), and SEED3 alone straight after a take
seed_access     SEED reads with every PPROT return zero; non-secure and
                unprivileged SEED writes end with PSLVERR; a sequence with one
                refused word does not take, and neither does a refused SEED3
                with all three words written, while the secure SEED3 after it
                does; on the smoke build every SEED access ends with PSLVERR,
                STATUS[5] and CONFIG[15] read zero and no command ends with
                not seeded
reseed_traffic  full traffic in both directions with key switches, and reseeds
                every 60 to 900 cycles, a third of them followed at once by
                another that lands in the warm-up; STATUS[5] is read set after
                each, and every output beat is checked against the model
masked_reset    SEED0 to SEED2 written, then a reset in mid-traffic with keys
                loaded; the first access after the reset (a SEED3 write) ends
                with PSLVERR because the reset cleared the written bits, a
                SEED0 write before ready completes, STATUS[5] reads clear,
                a key load and a session-key load end with not seeded, and
                SEED1 to SEED3 complete the seed; traffic after it matches
                the model
==============  ===============================================================

The errors test reads 0x1C8 as the first unmapped address, and reads SEED0,
which gives zero in a masked build and PSLVERR in an unmasked one.

Seeding cover points
~~~~~~~~~~~~~~~~~~~~

``seed_cg`` in ``lve_coverage`` has one bin for each seeding state and
refusal, and ``result_cg`` has a bin for result 19.

======================  ======================================================
bin                     hit when
======================  ======================================================
not_seeded              STATUS[5] is read clear in a masked build before any
                        take since reset
warming                 STATUS[5] is read clear after a first take
seeded                  STATUS[5] is first seen set after a take
reseeded                a SEED3 write takes while STATUS[5] is set
reseed_warming          a SEED3 write takes within 24 cycles of the last take
refused_partial         a secure SEED3 write ends with PSLVERR
refused_prot            a SEED write that is not secure privileged ends with
                        PSLVERR in a masked build
unmapped                a SEED access of an unmasked build
key_load_refused        a key load ends with not seeded
sk_load_refused         a session-key load ends with not seeded
derive_refused          a derive ends with not seeded
======================  ======================================================

Run times
~~~~~~~~~

Measured on a shared machine under heavy load, so the figures are upper
bounds. The ONU build in Verilator took 92 s to build at NPROC=3, and its
coverage build 113 s. The masked smoke coverage build took 115 s. Each
seeding test runs 7,000 to 13,000 cycles and takes 1 to 2 s in Verilator
and 2 to 7 s in the simulator. Of the older ONU tests in Verilator,
``max_frame`` (72,840 cycles, 10 s), ``recovery`` (74,763 cycles, 8 s) and
``mc_timing`` (31,770 cycles, 6 s) are the longest, and the others take 1 to
4 s. The masked builds ran no slower per cycle than the unmasked smoke build.

Leakage test
~~~~~~~~~~~~

``make leakage`` runs a fixed-versus-random Welch t-test on the masked
pipeline and on the masked core (``dv/unit/leak``), outside CI. Each
testbench seeds the engine's own generator and feeds its output to the unit
as the engine does. Every block uses the FIPS-197 C.1 key, and a fair coin
picks each block's class: the C.1 plaintext or a random block. The points
are every bit of every register, each register's and each share's Hamming
distance between consecutive cycles, and the output shares of every masked
S-box, which are the stage B inputs. A pipeline register's sample goes to
the block at its stage, and a core register gives one point for each of the
22 steps of a block. A point leaks only if it passes 4.5 with the same sign
in both runs, on seeds 1 and 2, at 100,000 blocks a class.
``dv/unit/leak/registers.txt`` names every register of the masked units as
tested or public, and a script fails the test if a register of the RTL is
in neither list.

=========  ==========  ===============  ========  =============================
unit       bit points  distance points  constant  public registers (not tested)
=========  ==========  ===============  ========  =============================
pipeline   29,184      2,160            0         valid and tag registers, the
                                                  recombined output register
core       84,480      4,950            27,717    the recombined result, the
                                                  step counter and control
=========  ==========  ===============  ========  =============================

The S-box output shares were added because stage B adds a key share, with
entry masks of its own, to every S-box output before any register. With
registers and distances alone the copy without refresh bits did not leak
(largest |t| 4.40 in the pipeline and 4.67 in the core, neither repeated).

``make leakage-bugs`` runs the same test on two copies of ``rtl/`` with
deliberate test bugs, each made by one sed expression in the build folder:
the entry split with zero masks, and the rounds with zero refresh bits. Each
copy must leak in both runs.

=========  ========  ==========================  ==========================
copy       unit      largest |t|, seed 1         largest |t|, seed 2
=========  ========  ==========================  ==========================
clean      pipeline  4.81 (2 points past 4.5)    4.13
clean      core      4.14                        4.25
entry      pipeline  318.6 (130 points past)     319.5 (130 past)
entry      core      318.6 (128 past)            318.7 (129 past)
refresh    pipeline  6.19 (8 past)               6.76 (4 past)
refresh    core      13.6 (12 past)              13.4 (17 past)
=========  ========  ==========================  ==========================

The rows are release 1.6's, on the masked entry that splits the block and
the key apart. No point of the clean RTL leaks. The two points of the
pipeline's first run stayed below 4.5 in the second. The entry copy leaks
from the input share registers on, in the pipeline and the core alike,
because share 0 of the state now holds the block itself. With the old
entry the core's share 0 held the block XOR the key, and its |t| reached
1,794. The refresh copy leaks on output share 3 of the S-box of state
byte 0 in the first round, whose input is zero in the fixed class, with a
smaller margin than the entry copy: 2 points of the pipeline and 11 of the
core leak in both runs. The runs took 20 s to 70 s each on a quiet machine
and about nine minutes at a load of 20 to 32, so both targets stay outside
CI. The leakage test probes registers and S-box outputs, so it cannot see
the block XOR the key on a wire ahead of the input registers. The cone
check's entry rule covers that. The statistics' self-check
(``test-leak_self``) runs in CI.

Proofs of the masked S-box
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal-mask`` states that each cubic layer gives its power map and
that the S-box gives the FIPS-197 S-box of the XOR of its input shares, for
every sharing and every refresh value. None of its three jobs ends within
its 900 s limit (abc pdr, smtbmc with yices and bitwuzla, and ABC's
combinational provers were tried on layer 1, a miter of about 11,500 AND
gates over 56 inputs), so the target fails and stays outside CI. The
test ``mask_sbox``, which takes every input value with random and with zero
masks, and the checks that the proof harness binds into every S-box of the
mask unit tests stand in its place.

Netlists
--------

We check the netlists of the layout build outside CI, after synthesis and
after the router. ``make pnr`` and ``make pnr-whole`` end each run with the
equivalence check of the routed netlist against the RTL, and ``make
eq-layout`` reruns it on a netlist that is already there. A netlist is
proved whole, with its macros compared at their pins. The proof starts from
a reset of two cycles and does not look for glitches on the clock and reset
nets, whose netlist form must be plain buffers and the reset synchronizer.
The recipe fails before the proof when the reference holds an x, because
a don't-care there would let any netlist value pass. The RTL is written so
that no reference of any build holds one (doc/microarchitecture.rst,
Layout).

``make gate`` runs two simulations of a netlist from X, with the kit's cell
models and no delays (``GATE_NETLIST`` selects the routed netlist):

* the random test of ``test-top-layout`` at full length, checked against the
  model as in every top-level run;
* the reset check of ``dv/gate/``, which holds reset for 8 cycles and then
  for 1,000 cycles requires every TVALID, TREADY and TLAST, PREADY, PSLVERR
  and the interrupt to be known. It also requires the outputs that the
  specification names to be low in reset and for the two cycles after
  release, STATUS to show ready and ID to read its value. Run without reset
  (``+RESET_CYCLES=0``) it fails on every output, so the check can fail.

The last runs:

============  ================================  =================================
check         synthesized netlist, this         routed netlist of the whole
              release                           build, this release
============  ================================  =================================
equivalence   not run                           proved in about 3 minutes
random test   pass, 63,762 checks, 18 s         pass, 63,762 checks, 19 s
reset check   pass, 9,363 checks                pass, 9,363 checks
============  ================================  =================================

The reset check of this release also checks the two new TREADY ports
(``s_us_tready_o`` low in reset and known after it), which is where its extra
checks come from. The routed netlist of release 1.1 passed with 63,761 and
8,350 checks. The routed netlists of every unit run of the layout build and
of the ONU build were each proved equal to their RTL.

Before the output TLAST of the combine unit was reset, the reset check failed
on both netlists and on the RTL, with ``m_ds_tlast_o`` and ``m_us_tlast_o``
unknown until the first beat. An earlier synthesized netlist was proved
equal too. To see that the check can fail, we replaced one output buffer of
the routed netlist (``prdata_o[7]``) by an inverter in a copy and ran
``make eq-layout`` on it. It ended NOT-EQUIVALENT after about 15 minutes and
named that output and cell. This is a deliberate test fault, applied to a
copy of the netlist only.

Coverage
--------

``make coverage`` merges the line and branch coverage of the unit tests and of
the top-level runs in the smoke, layout and ONU coverage builds, and requires 90 %
of the RTL lines and branches. It then merges the cover points of the
testbench and fails if any bin that is not marked unreachable was missed in
every run, naming each missed bin.

The target fails when any run fails, unless the run is listed in KNOWN_FAILS
(``coverage/top/BUILD-TEST-SEED``). It also fails when a run leaves no data
file, when the merge holds no design line or branch, or when a line of the
merged data cannot be read. A line of the RTL counts once, whichever build
reached it, because each build names the file by its own relative path and
the check reduces the paths first. Branches are counted per instance, as
Verilator reports them.

The cover points are sampled in ``lve_coverage`` (``dv/tb/lve_tb_pkg.sv``) from
the ports and from the model's answers, never from RTL signals.

============  ===============================================  =======================================  =========================
covergroup    sample                                           bins                                     reached by
============  ===============================================  =======================================  =========================
outcome_cg    outcome and class of every fragment, per         transmit passed, dropped in classes 1    smoke (passed, frame),
              role, at its last input beat (on the             to 7, cut for length. Receive passed,    errors, reset (init),
              contract port, from the observed output)         flagged and dropped in classes 1 to 7,   contract, lost_mark,
                                                               cut for length and contract, dropped     recovery (US flagged
                                                               for contract and init                    descriptor and port ID),
                                                                                                        us_drop (US dropped
                                                                                                        header, key and reuse),
                                                                                                        bursts (burst; the
                                                                                                        transmit burst drop on
                                                                                                        the ONU only)
length_cg     descriptor length of every input fragment,       1-8, 9-16, 17-64, 65-1024 and over       random (over 1,024),
              crossed with the direction                       1,024 bytes                              all others
key_index_cg  key_index on the last beat of every output       transmit 0 to 2, receive 0 to 3          random (slot B), errors
              fragment                                                                                  (US 3, flagged)
switch_cg     a taken bit that rises in the model across one   DS and US, unicast and broadcast         random
              fragment or command, crossed with the kind
result_cg     CMD_STATUS result of every command, and          every code but 7, with 15 to 17 from     errors, smoke (ok),
              MC_RESULT for aborted                            CMD_STATUS and 18 (aborted) from         table_full (full), mc_*
                                                               MC_RESULT
hold_cg       cycles a transmit output beat waited with        0, 1-7, 8-63, 64 and more                backpressure
              TREADY low
mark_cg       frame mark kind from the model's confirmed       confirmed, unconfirmed, skip-candidate   errors, lost_mark
              count, crossed with the direction                confirmed
ecc_event_cg  ECC_LAST whenever a read shows a new value       corrected and uncorrectable by fragment  ecc_flips, ecc_poison,
                                                               and by scrub, half 0, half 1 or both,    ecc_repair
                                                               unicast or broadcast row
ecc_flip_cg   every backdoor flip and every accepted load      backdoor and injection crossed with one  ecc_flips, ecc_zeroize
              that injection flips by one or two bits          bit in either half, two in either half
                                                               and one in each half. Method, count and
                                                               halves crossed with the row kind
ecc_case_cg   the cases of the key store tests, as each one    injection above 143, of equal positions  ecc_flips, ecc_poison,
              completes                                        and before a refused load, zeroize with  ecc_zeroize, ecc_repair
                                                               injection armed and with errors
                                                               outstanding, flips in an invalid slot,
                                                               poisoned active, target, idle and
                                                               broadcast slots, a load refused as in
                                                               use and one accepted into a poisoned
                                                               target, an announcement refused as
                                                               empty, a load behind the corrected read
                                                               of its row
framing_cg    outcome of every fragment by role and line       passed, burst error, other error, for    every build; burst errors
                                                               transmit and receive on DS and US        on a transmit line on the
                                                                                                        ONU only
tx_burst_cg   the transmit-with-bursts cases of the ONU        a beat held inside a burst, a burst      ONU latency, backpressure,
                                                               after 64 idle cycles, a second burst     bursts, load
                                                               in a frame, another owner's burst, a
                                                               broadcast port ID in a burst, a burst
                                                               mark two cycles after a one-beat
                                                               fragment
rx_frames_cg  another ONU's port ID at a receive direction     flagged, dropped                         ONU random, us_drop
              without bursts
mc_command_   every command of opcodes 8 to 11 as it ends      opcode; message length 0, 1-15, 16,      mc_keys, mc_mic,
cg                                                             17-47, 48, 49-2046, 2047, 2048; MIC      mc_zeroize, mc_access
                                                               length by direction; result by opcode
                                                               (derive ok, no session key,
                                                               uncorrectable, in use, pending, grace,
                                                               bad argument; generate ok and aborted;
                                                               check ok, mismatch and aborted;
                                                               session-key load ok and bad argument)
mc_sk_event_  SK_LAST whenever a read shows a new value        command or scrub, corrected or           mc_ecc
cg                                                             poisoned, crossed with half 0, half 1
                                                               or both
mc_access_cg  the access cases of the management tests         non-secure argument read and write,      mc_access, mc_mic,
                                                               non-secure CMD write of each opcode 5    mc_zeroize
                                                               to 11, buffer access during a MIC and
                                                               during the reset clear, MIC0 or MIC1
                                                               write during a MIC, key load and
                                                               session-key load with a key register
                                                               not written, zeroize accepted during a
                                                               MIC
============  ===============================================  =======================================  =========================

The following bins are ``ignore_bins``, because the design cannot reach them
at the top level.

======================================  ===================================================================
bin                                     reason
======================================  ===================================================================
tx_flagged                              transmit drops every fragment with a class
tx_contract_init                        transmit has credits, and its input is closed until the engine is
                                        ready
tx_reserved                             transmit never uses key_index 3
frames_burst_error                      a line without bursts has no burst error
zeroizing                               zeroize holds the command until its sweep ends, and commands run
                                        one at a time
repair_corrected                        a repair counts its own read only when that read is uncorrectable
repair_uncorrectable                    it needs a second flip in the half between the read that requests
                                        a repair and the repair's own read, a few cycles apart, and the
                                        testbench cannot place a flip against the merge. The port control
                                        unit test reaches it by holding the lanes full while the row
                                        changes
======================================  ===================================================================
