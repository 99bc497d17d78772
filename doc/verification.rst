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
(US ahead of DS in the same cycle, the order of the port merge) and for every
command before its CMD write. It returns the expected output beat and flags
that say whether the fragment starts, ends, is dropped, cut or encrypted, and
under which class.

On every beat the scoreboard checks:

* TDATA, TKEEP, TLAST and TUSER of each output beat against the model;
* the output cycle, which is ``t + 48`` on US and, on DS, the cycle given by a
  model of the delay line, read stage and output register stepped on the
  sampled TREADY;
* that a DS beat held by the sink stays stable, and that no output beat
  appears that the model does not expect;
* that the outputs and PREADY stay low in reset and for the two cycles after.

At the end of each test every queue must be empty, and the scoreboard reads
both counters of every class and port-direction, IRQ_STATUS and the model's
rule violations. Every command result is compared with the model as it
comes.

The four rules are checked in every test:

#. No counter block is used twice under one key. The scoreboard keeps every
   keystream half it has seen, and the model keeps a fingerprint of every
   block it encrypts.
#. A fragment provisioned as encrypted never leaves DS in clear or under a
   retired key. Its key_index must be 1 or 2, its payload must differ from
   the input, and the model counts any use of a retired key as a violation.
#. Every input byte is sent once and in order or counted once, so the byte
   counters of a port-direction add up to its input bytes.
#. Every port recovers by the next frame start. After each injected fault
   the scoreboard probes the next fragment of that port-direction that the
   model passes clean and requires it to leave clean and correct, which is
   stronger than recovery at the next frame start.

Top-level tests
---------------

Each test is selected with ``+LVE_TEST`` and runs at the seeds of
``dv/tb/test.mk`` in the simulator. The last column marks the tests that also
run in the coverage build, at the first of their seeds.

============  ===========================================================  ========
test          stimulus and own checks                                      coverage
============  ===========================================================  ========
smoke         random traffic on the smoke build                            yes
random        random traffic and policy, fragments up to 1,400 bytes, two  yes
              rounds of key switches on every context
layout        the random test on the layout build                          no
latency       no backpressure, every beat leaves at exactly 48 cycles      yes
backpressure  long, then short sink holds, no deadline miss                yes
errors        every fault kind, refused commands, restart, zeroize, APB    yes
              errors and the interrupt
reset         reset under traffic, traffic and an access right after it    yes
load          line rate on every port-direction, pipeline counters         yes
hold_short    1 to 8 byte fragments under long holds                       no
commands      reads, modifies and refused key loads under full traffic     no
throughput    1,024-byte DS fragments with no TREADY stall                 no
contract      US beats every cycle, drops and cuts for the contract        yes
lost_mark     lost frame marks and the skip-candidate confirmation, a      yes
              frame error after every lost mark
recovery      random faults, each followed by a probe that must pass       yes
us_drop       header, key and reuse faults on the US of even ports,        yes
              dropped by policy and then flagged, each fault counted in
              its class and the counters checked after each policy
table_full    one port's classifier filled to its 2,056 entries under      yes
              traffic, refused inserts, every entry read back, deletes
              and inserts until full again
bursts        US fragments outside their burst window, of another ONU or   yes
              the broadcast port ID, in truncated, overlapping and
              over-long bursts, with the burst class flagged in one half
              and dropped in the other. The model's US counters must
              match the framer's own count of every class.
============  ===========================================================  ========

``make load`` and ``make recovery`` run the load and recovery tests at length
outside CI.

``table_full`` inserts random port IDs on one port until all 2,056 entries are
taken, which needs 3,000 to 4,000 inserts, and then reads back every entry.
With the reads, deletes and refused inserts it issues about 7,500 commands and
runs for about 130,000 cycles. That takes at most about a minute on the
default build in the simulator, and about 20 seconds on the smoke build in
Verilator. The model decides every result, and the test requires table-full
results both before and after the deletes.

In ``lost_mark`` the frame before each lost mark carries only short fragments
near offset 0. The lost frame keeps the fragment end of that frame, so its
first fragment fails the descriptor check and the later ones reach the frame
check. The test requires a frame error for every lost mark.

Unit tests
----------

Every unit test in ``dv/unit/`` runs at its seeds in the simulator and in
Verilator (``make test``): ``lve_ram`` and ``lve_fifo``, the AES S-box and
pipeline against FIPS-197 and OpenSSL, the classifier, ``lve_combine``,
``lve_err_stats``, ``lve_intake``, ``lve_ks_sched``, ``lve_port_ctrl`` and the
self-test.

Keystream deadline misses are covered by unit tests, because the top level
meets every deadline while the rate contract holds. The combine test delivers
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

Coverage
--------

``make coverage`` merges the line and branch coverage of the unit tests and of
the coverage runs of the top-level testbench on the smoke build, and requires
90 % of the RTL lines and branches. It then merges the cover points of the
testbench and fails if any bin that is not marked unreachable was missed in
every run, naming each missed bin.

The cover points are sampled in ``lve_coverage`` (``dv/tb/lve_tb_pkg.sv``) from
the ports and from the model's answers, never from RTL signals.

============  ===============================================  =======================================  =========================
covergroup    sample                                           bins                                     reached by
============  ===============================================  =======================================  =========================
outcome_cg    outcome and class of every fragment, per         DS passed, dropped in classes 1 to 3     smoke (passed, frame),
              direction, at its last input beat (on the        and 5 to 7, cut for length. US passed,   errors, reset (init),
              contract port, from the observed output)         flagged and dropped in classes 1 to 7,   contract, lost_mark,
                                                               cut for length and contract, dropped     recovery (US flagged
                                                               for contract and init                    descriptor and port ID),
                                                                                                        us_drop (US dropped
                                                                                                        header, key and reuse),
                                                                                                        bursts (US burst)
length_cg     descriptor length of every input fragment,       1-8, 9-16, 17-64, 65-1024 and over       random (over 1,024),
              crossed with the direction                       1,024 bytes                              all others
key_index_cg  key_index on the last beat of every output       DS 0, 1, 2 and US 0 to 3                 random (slot B), errors
              fragment                                                                                  (US 3, flagged)
switch_cg     a taken bit that rises in the model across one   DS and US, unicast and broadcast         random
              fragment or command, crossed with the kind
result_cg     CMD_STATUS result of every command               every code but 7                         errors, smoke (ok),
                                                                                                        table_full (full)
hold_cg       cycles a DS output beat waited with TREADY low   0, 1-7, 8-63, 64 and more                backpressure
mark_cg       frame mark kind from the model's confirmed       confirmed, unconfirmed, skip-candidate   errors, lost_mark
              count, crossed with the direction                confirmed
============  ===============================================  =======================================  =========================

The following bins are ``ignore_bins``, because the design cannot reach them
at the top level.

======================================  ===================================================================
bin                                     reason
======================================  ===================================================================
ds_flagged                              DS drops every fragment with a class
ds_dropped_burst                        burst checks are US only
ds_contract_init                        DS has TREADY, and its input is closed until the engine is ready
ds_deadline, us_deadline                every block meets its deadline while the rate contract holds. The
                                        combine unit test reaches a miss in each direction
ds_reserved                             DS never uses key_index 3
zeroizing                               zeroize holds the command until its sweep ends, and commands run
                                        one at a time
======================================  ===================================================================
