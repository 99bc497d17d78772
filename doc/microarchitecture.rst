Louver-ENC microarchitecture
============================

The engine is split into a per-port control path, which decides what happens
to each fragment and with which key and counter, and a shared keystream path,
which computes AES blocks and combines them with the delayed payload. The
control path has a bounded depth and finishes well before the payload reaches
the combine stage, so every decision is known before the first byte leaves.

::

   s_ds/s_us[p] -> lve_intake (x2P) --beats--> lve_combine (x2P) -> m_ds/m_us[p]
                      |  ops      \ticks             ^ decisions  ^ keystream
                      v            v                 |            |
                 lve_port_ctrl (xP) --decisions--> lve_cb_gen (x2P)
                   classifier, switch scheduler,      | requests
                   key store, reuse guards            v
                                                 lve_ks_sched -> lve_aes_pipe (xN)
   APB -> lve_apb_regs -> commands, config    lve_err_stats <- stat events
                          lve_selftest (KAT through every pipeline out of reset)

Port-direction ``pd = 2 * port + dir`` with dir 0 for DS and 1 for US. Types
are in ``lve_pkg``. Every unit takes ``CFG`` and, where it serves one
direction, ``DIR``. A unit of one direction asks ``dir_is_tx(CFG.role, DIR)``
whether it transmits or receives, and tests ``DIR`` itself only for what
follows the line: burst framing on US, the counter block's direction bit and
the broadcast context on DS.

Timing contract
---------------

A beat accepted at the input in cycle ``t`` appears on its combine unit's beat
port in cycle ``t + INTAKE_BEAT_DELAY`` (2) and leaves at ``t + 48``. The
cycle stamp is an 8-bit counter from the top, the same value in every unit.

* The intake pushes a fragment's op in cycle ``t + 1`` or ``t + 2`` after its
  first beat. Under the rate contract the port control pipeline delivers the
  decision at most 13 cycles after the op push (see key store protection).
  The combine unit needs it before the first beat's release.
* A tick for every accepted beat that starts a block (every beat with 16-byte
  beats, the even beats with 8-byte beats) carries the beat's input stamp
  and whether the beat ends its fragment. The deadline of the block's request is ``stamp +
  KS_DEADLINE_OFFSET`` (23).
* A request granted in cycle ``g`` enters a pipeline in cycle ``g`` and its
  result is on the pipeline output in cycle ``g + AES_LATENCY`` (22). The
  combine unit writes it into its ring so that a beat with output cycle ``g +
  25`` or later can use it. A grant at the deadline therefore serves its beat.

Credits
-------

The intake owns one counter per credit and stops accepting (transmit) or
starts the contract rule (receive) when one runs out. Each return is a one-cycle pulse, at
most one per source per cycle.

============  ===================  ===================  =============================
credit        taken by the intake  returned by           pulse
============  ===================  ===================  =============================
FIFO entry    every beat           combine               ``fifo_pop``
record        every fragment       combine               ``record_free`` (last beat gone)
op queue      every packet start   port control          ``op_pop``
decision      every fragment       CB generator          ``dec_pop``
ring slot     every tick           CB generator          ``ring_cancel`` (block not requested)
ring slot                          combine               ``ring_free`` (slot freed)
tx backlog    every transmit tick  keystream scheduler   granted or cancelled (internal)
============  ===================  ===================  =============================

The receive FIFO keeps one entry in reserve for a contract terminator.

Unit interfaces
---------------

``lve_intake #(CFG, DIR)``, one per port-direction, holds the frame and burst
tracker (``lve_frame_tracker``) and the fragment checks of classes 1 to 4,
the length rule and the credits.

====================  ====  =============================================
port                  dir   meaning
====================  ====  =============================================
s_tvalid_i ...        in    the input stream, TUSER as ``lve_tuser_t``
s_tready_o            out   transmit: the credits; receive: high out of reset
ready_i               in    engine initialized and self-test passed
frame_len_i           in    frame length register of the direction
stamp_i               in    cycle stamp
op_valid_o, op_o      out   ``lve_op_t`` to the port's merge lane
op_pop_i              in    credit return
beat_valid_o, beat_o  out   ``lve_beat_t`` to the combine unit
tick_valid_o, tick_o  out   ``lve_tick_t`` to the CB generator (and tx backlog)
fifo_pop_i            in    credit returns
record_free_i         in
dec_pop_i             in
ring_cancel_i         in
ring_free_i           in
backlog_ok_i          in    transmit: the engine backlog has room this cycle
stat_valid_o, stat_o  out   ``lve_stat_ev_t`` for drops seen at intake
====================  ====  =============================================

Records are numbered by a running fragment counter modulo the record count,
so the combine unit and CB generator see them in order. Marks take a FIFO
entry and an op but no record.

``lve_port_ctrl #(CFG)``, one per port, merges receive, transmit and command
ops (receive first, then transmit, then commands; a command that has waited 8
cycles goes next, and a transmit op that has waited more than 5 cycles goes
ahead of receive)
into one in-order pipeline: hash, classify (``lve_pid_classifier``), select
(``lve_switch_sched``), key (``lve_key_store``), check (the key store's
decoder, two ``lve_reuse_guard``) and decide. Scrub reads and repairs of
``lve_key_scrub`` take the merge cycles that nothing else wants. The unit
keeps each direction's frame state (confirmed count and whether one exists)
from the ops that pass the merge.

======================  ====  ===========================================
port                    dir   meaning
======================  ====  ===========================================
ds_op_valid_i, ds_op_i  in    DS lane, ``lve_op_t``
us_op_valid_i, us_op_i  in    US lane
ds_op_pop_o             out   credit return to the DS intake
us_op_pop_o             out   credit return to the US intake
cmd_valid_i, cmd_i      in    ``lve_cmd_t``, held until cmd_ready_o
cmd_ready_o             out
rsp_valid_o, rsp_o      out   ``lve_cmd_rsp_t``, one pulse per command
rx_policy_i             in    receive policy bits, one per class
ds_dec_valid_o          out   ``lve_decision_t`` per fragment, in order
ds_dec_o                out
us_dec_valid_o          out
us_dec_o                out
init_done_o             out   reset clearing sweep finished
zeroizing_o             out   a zeroize sweep is running
scrub_cfg_i             in    ``lve_scrub_cfg_t`` from ECC_CTRL
inject_i                in    ``lve_ecc_inject_t``, armed for this port only
inject_done_o           out   a key load used the armed setting
ecc_valid_o, ecc_o      out   ``lve_ecc_ev_t``, one counted event
scrub_pass_o            out   the scrubber has checked row 257
======================  ====  ===========================================

``lve_cb_gen #(CFG, DIR)``, one per port-direction, pairs each tick with its
fragment's decision (both arrive in fragment order) and either requests the
block (``ACT_CRYPT``) or cancels it. The request is offered straight from the
heads of its tick and decision queues, with no register between, and the key
has a queue of its own beside the rest of the decision. A decision leaves
with the tick that the intake marks as its fragment's end, or with its last
block by length when the intake bounds the fragment by its length. With
8-byte beats the end beat can be odd and send no tick, and a receive fragment
cut for room sends no more ticks. Such a decision leaves in a cycle of its
own once a tick of another record reaches the head, and the beat without a
tick makes up that cycle. With 16-byte beats every transmit end is marked,
so no transmit decision waits. It numbers ring slots by a running count
of requested blocks modulo the ring depth, which is the order in which the
combine unit consumes them.

==================  ====  ===========================================
port                dir   meaning
==================  ====  ===========================================
tick_valid_i        in    ``lve_tick_t``
dec_valid_i, dec_i  in    ``lve_decision_t``
req_valid_o, req_o  out   ``lve_ks_req_t`` to the scheduler
req_ready_i         in
dec_pop_o           out   decision credit return
cancel_o            out   ring credit return, and tx backlog return
==================  ====  ===========================================

``lve_ks_sched #(CFG)`` keeps a queue of 2 requests per port-direction (3 with
16-byte beats, so that a push and a grant can meet in every cycle while a
granted request still holds its entry) and grants up
to ``CFG.pipelines`` requests a cycle, earliest deadline first, receive before
transmit on equal deadlines, then by rotating port order, at most one per
port-direction. A receive request already past its deadline is discarded and
reported to the combine unit, and a transmit request never is. It also keeps
the transmit backlog and the issued count of every pipeline.

``lve_aes_pipe #(tag_t)``, ``CFG.pipelines`` instances, one block per cycle,
latency ``AES_LATENCY``, tag ``lve_ks_tag_t``.

``lve_combine #(CFG, DIR)``, one per port-direction: delay FIFO, keystream
ring, decision records, XOR and output register. It consumes ring slots in
order, one per block of each ``ACT_CRYPT`` fragment, for every beat that
reaches it (sent or discarded), and frees a slot only when its block has
arrived or was discarded and the consumer has passed it. The delay FIFO keeps
only the lanes of the build's beat. The ring sits behind ``lve_ram_1r1w`` in
every build, so the 25G transmit ring of 64 x 128 bits goes to macros. It is
read in the cycle of the FIFO read, at the slot that the popped beat will
find at the head, and a bypass register catches a block written in that
cycle or while the beat waits in the read stage.

==================  ====  ===========================================
port                dir   meaning
==================  ====  ===========================================
beat_valid_i        in    ``lve_beat_t``
dec_valid_i, dec_i  in    ``lve_decision_t``
ks_valid_i          in    keystream block for ``ks_slot_i``
ks_slot_i, ks_i     in
discard_valid_i     in    the request for ``discard_slot_i`` was dropped
m_t*                out   the output stream, m_tready_i on transmit only
fifo_pop_o          out   credit returns
record_free_o       out
ring_free_o         out
stat_valid_o        out   ``lve_stat_ev_t``, one per fragment outcome
==================  ====  ===========================================

``lve_apb_regs``, ``lve_err_stats``, ``lve_selftest`` and the management
crypto unit ``lve_mc_unit`` sit beside the datapath. The register block keeps
its command flow in ``lve_apb_cmd`` (CMD checks, the key registers and their
written bits, the wait on the port and the management unit, a derive's key
load and the abort rule) and the management registers and message buffer
window in ``lve_apb_mc``. The top level owns the cycle stamp, the reset synchronizer, the
routing of pipeline results to the combine units by tag, and the self-test
multiplexer in front of the pipelines.

Statistics
----------

``lve_err_stats`` keeps a fragment counter and a byte counter of 48 bits for
each class and port-direction, 384 counters in the default build. Each
port-direction can deliver one event from its intake and one from its combine
unit in a cycle. An event adds its fragment and its dropped bytes to its own
class and its sent bytes to class none, so at most three classes of a
port-direction change in one cycle. Each port-direction therefore has three
update lanes, each with one fragment adder and one byte adder, in place of an
adder for every counter.

======  ==============================================================  =============
lane    takes                                                           writes
======  ==============================================================  =============
none    the sent bytes of both events, and events of class none         class none
0       the intake event's error class, and the combine event when it   classes 1-11
        has the same class
1       the combine event's error class when it differs from lane 0's   classes 1-11
======  ==============================================================  =============

The update takes two cycles:

* In the cycle of the events, the lanes are formed and registered with a
  one-hot class select. A lane has one select for both counter types, and
  it stays zero when both increments are zero. The counted pulse to the
  interrupt status is registered in the same cycle.
* In the next cycle, lanes 0 and 1 read the selected counter through an
  AND-OR tree, add their increment and write it back on the gated clock of
  the class. Class none needs no read select. A counter that no lane
  selects keeps its value and is not written.

Lanes 0 and 1 never select the same class, so a counter has at most one
writer in a cycle. Two events of one class in one cycle are summed in lane 0
and counted together. A snapshot copies the counter registers, so a snapshot
in the cycle in which a counter is written holds the value before that
write, as the specification requires. The latencies are those of the
earlier design, in which every counter added a registered increment in every
cycle: an event shows in a snapshot taken two cycles later, the copy is on
the output one cycle after the snapshot, and the counted pulse follows the
event by one cycle.

Each pair of counters, the fragment and the byte counter of one class and
port-direction, runs on its own gated clock, so 192 gates in the default
build and one more for the snapshot register. A lane carries one class select
for both counter types, set when either of its increments is nonzero. The
gate of an error class opens when lane 0 or lane 1 selects it, and the gate of
class none when either of its increments is nonzero. The counter of the pair
that has nothing to add is written with its own value. The flops therefore
need no hold multiplexer, and the separate fragment and byte selects and the
two enables of class none (368 registers) are gone. The gate enables come
from the select registers, a full cycle ahead of the edge that they let
through. Latencies and the snapshot rule are unchanged.

Every gate is an instance of ``lve_clock_gate``. In synthesis it is the
library's integrated clock gate ``ICGx2_ASAP7_75t_R``, whose 92 fF load limit
covers the 96 flops of a pair with their wiring. In simulation it is a latch
that is transparent while the clock is low, followed by an AND.

==============  =========  ==================================================
port            direction  function
==============  =========  ==================================================
``clk_i``       in         free-running clock
``en_i``        in         enable, taken while ``clk_i`` is low
``test_en_i``   in         scan enable, OR-ed with ``en_i`` (tied low, the
                           design has no scan)
``clk_o``       out        gated clock
==============  =========  ==================================================

The gates are also open in reset and in the first cycle after it, driven by
one register that the reset sets. The counters clear through their
asynchronous reset in any case, but a simulator that starts the reset
synchronizer at 0 (Verilator with random start values) sees no falling edge
of the reset, and a flop then clears only at a clock edge. With the gates shut
in reset, the layout build's random test in Verilator read random counter
values. The lanes leave reset empty, so the extra edge after reset writes
zero. The register keeps the synchronized reset out of the enable logic. With
the reset itself in the enables, the default build met the clock by only
23 ps, on the path from the reset synchronizer to ``pready_o``.

Key store protection
--------------------

Every key row is stored as a 144-bit codeword in the layout of the
specification, and every read of a row is checked before its key is used.
The unicast rows keep the 256 x 128 key RAM and add a 256 x 16 RAM for the
check columns (``u_check_ram``, flops by the wrapper's rule), which is
addressed, written and read in the same cycle. The broadcast rows are two
144-bit flop rows (``bcast_code_q``). No macro is added.

Key store code
~~~~~~~~~~~~~~

``lve_ecc_enc`` and ``lve_ecc_dec`` are combinational, and their users
register around them. Each half of a key is a (72,64) extended Hamming
codeword. Within a half we number the 72 bits by Hamming position:

========================  ========================================  ===============
bit of half h             Hamming position                          stored position
========================  ========================================  ===============
data bit i (key 64h + i)  the (i + 1)-th position from 3 up that    2i + h
                          is not a power of two (3, 5, 6, 7, 9 ...
                          71)
check bit j, j < 7        2^j                                       128 + 2j + h
overall parity            0                                         142 + h
========================  ========================================  ===============

Check bit ``j`` is the XOR of the data bits whose position has bit ``j`` set,
XORed with bit ``j`` of the row term ``M_h(r)``. The overall parity is the XOR
of the 64 data bits and the seven check bits, so every stored half has even
parity and the row never enters it.

The row maps are constant matrices from the 9-bit row ``r`` to 7 bits. Half 1
uses the map of half 0 on the bit-reversed row:

=========  ===============  ===============
check bit  M_0(r)           M_1(r)
=========  ===============  ===============
0          r[0] ^ r[7]      r[8] ^ r[1]
1          r[1] ^ r[7]      r[7] ^ r[1]
2          r[2] ^ r[8]      r[6] ^ r[0]
3          r[3] ^ r[8]      r[5] ^ r[0]
4          r[4]             r[4]
5          r[5]             r[3]
6          r[6]             r[2]
=========  ===============  ===============

Each map has a kernel of dimension 2. That of ``M_0`` is spanned by
``0x083`` and ``0x10C``, that of ``M_1`` by ``0x061`` and ``0x182``, and the
two kernels share only zero, so the stacked map ``[M_0; M_1]`` is injective.
A read of row ``r`` that finds the codeword of row ``r2`` therefore has the
syndrome ``M_h(r ^ r2)`` with even parity in each half, and it is non-zero in
at least one half, which makes the read uncorrectable. Of the 66,306 ordered
pairs of rows 0 to 257, 528 are told apart by one half only. Note that the
zero key of row 0 is the all-zero word, while every other row's zero key has
check bits set.

The decoder recomputes the check bits and the parity of each half from the
bits read and compares them with the stored ones, giving a 7-bit syndrome
``s`` and the parity of all 72 bits:

========  ===============  =============  =================================
parity    syndrome         outcome        action
========  ===============  =============  =================================
even      0                clean          none
odd       0                corrected      the overall parity bit is flipped
odd       1 to 71          corrected      the bit at position ``s`` is flipped
even      not 0            uncorrectable  none
odd       72 to 127        uncorrectable  none
========  ===============  =============  =================================

``state_o`` is the worse of the two halves and ``halves_o[h]`` is set when half
``h`` is not clean. ``key_o`` and ``code_o`` carry the corrected halves, and an
uncorrectable half is passed through as read. The decoder recomputes the check
bits in exactly the form of the encoder, because the proof relies on the shared
structure. Synthesis rebalances the trees, so this costs no depth.

Each half of the decoder is seven XOR trees of up to 38 inputs (35 data bits,
the check bit and two row bits), a 72-input parity tree, a compare of the
syndrome with each of the 72 positions gated by odd parity, and one XOR per
bit. There is no priority chain. We timed it at the slow corner in a wrapper
that is not kept in the repository: the key RAM macro, the 16 check flops of a
row and the broadcast rows with their select in front, and registers behind.
``make synth`` on the wrapper met 533 MHz. Synthesis spends spare time on
area, so it reports 0 ps to spare. Built for speed, the same wrapper reached a
period of 799 ps, which leaves 1,077 ps of the 1,876 ps period. The latest
path starts at the broadcast select.

The proof ``dv/formal/ecc.sby`` runs one encoder and seven decoders on free
inputs, so it covers every key, every pair of rows ``r != r2`` in 0 to 257,
every pair of positions and every 144-bit word:

* ``no_flip_a`` requires the codeword read at its own row to be clean and to
  give the key and the codeword back.
* ``single_flip_a`` requires one flip at any position to be corrected in its
  half, with the key and the codeword back.
* ``double_same_half_a`` requires two flips in one half to be uncorrectable in
  that half and to change no bit.
* ``double_two_halves_a`` requires one flip in each half to be corrected in
  both, with the key and the codeword back.
* ``other_row_a`` requires the codeword of ``r`` read as row ``r2`` to be
  uncorrectable and to change no bit.
* ``closure_a`` requires any word that is not uncorrectable to become a clean
  codeword of its row that carries the key given.

The harness has no state, so the proof is complete at every depth. ``abc
pdr`` proves all six in about 3 minutes. With trees grouped differently from
the encoder's, it had not finished after 8 minutes.

Pipeline
~~~~~~~~

The check stage sits between the key stage and the decide stage, so a
decision leaves one cycle later than before.

=======  ===========================  =================================================
cycle    stage                        key store
=======  ===========================  =================================================
m        merge                        scrub read or repair enters a free slot
m+1..3   hash, classify, select
m+4      switch and key               row read (key and check RAMs, or broadcast flops);
                                      load accepted
m+5      check                        decoder on the row read, into the check register;
                                      load written with the encoder, its valid, fresh
                                      and poisoned bits set
m+6      decide                       corrected key used; poisoning, counting, repair
                                      request; repair written from the check register
m+7      decision out
=======  ===========================  =================================================

The reuse guards read their marks in the check stage and compare them in the
decide stage. Their read, compare and update are one stage later as a whole,
so their forwarding is unchanged and their proof still applies. They sweep
their marks a cycle behind the key store's zeroize sweep, because the
fragment merged just ahead of a zeroize updates its mark in the first cycle
of the key sweep, and that update must come before the mark sweep.

A fragment whose read is uncorrectable is a key error, and its class wins over
reuse. It moves no mark, and receive flags or drops it by the policy bit of
the key class. The sweeps and the loads share one encoder, and a load XORs the
injection mask into its codeword when the port is armed.

Poisoning and counting
~~~~~~~~~~~~~~~~~~~~~~

Each slot has a poisoned bit in flops beside its valid and fresh bits. The
decide stage works on the read that the key stage issued two cycles before,
and two things can happen to its slot in between:

* An earlier read of the same row poisoned the slot. The read is then dead.
  It counts nothing, so a poisoning is counted once.
* A load or a zeroize ordered after the read was accepted. The read is then
  superseded. It is still counted, but it poisons nothing and requests no
  repair, because the row now holds a newer key.

An event is counted when the slot was valid at the read and the read is not
dead: a corrected fragment or scrub read, or an uncorrectable read of any
source. The poisoning clears valid and fresh. A zeroize in the key stage is
applied after a poisoning in the decide stage, and a load sets its bits in
the next cycle, after any poisoning of that cycle, so the load always wins.
The slot behind a load is empty, so no op sees the bits in between. In the switch
scheduler a poisoned slot counts as loaded for the in-use, pending and grace
refusals, except as the target of a switch that neither direction has taken.
Announcements see only the cleared valid bit, so a poisoned slot is empty.

Scrubber and repair
~~~~~~~~~~~~~~~~~~~

``lve_key_scrub`` keeps the scrub row, the interval counter and the port's
repair slot. The slot is free, held or pending.

* A scrub read enters when the slot is free and the interval has run out,
  and holds the slot until it reaches the decide stage. A corrected read of
  a valid slot then leaves its row pending, any other outcome frees the slot.
  Scrub reads are therefore at least 7 cycles apart, and a corrected scrub
  read never loses its repair.
* A fragment's repair request takes a free slot and is dropped otherwise.
  It wins over a scrub read that would enter in the same cycle.
* A pending repair enters the merge ahead of a scrub read. It reads the row
  again in its own pass and writes the corrected codeword from the check
  register when the read is corrected.
* A load accepted in the key stage frees a pending repair of its row. No
  repair enters while a key load is between the merge and the key stage,
  since such a repair would be ordered after the load and escape it.
* From the cycle after a zeroize is merged until its sweep ends, and before
  the clearing sweep out of reset has ended, the slot is free, nothing is
  offered and the scrub row returns to 0.

The pass pulse is given when the scrub read of row 257 reaches the decide
stage. By then the repair of every earlier row of the pass has been written,
because the scrubber waits for each repair to enter before its next read.

Merge rules
~~~~~~~~~~~

A scrub read or repair enters only when both lanes are empty, no command is
waiting and no bubble is open, so it never takes a slot from traffic. A key
load leaves one empty slot behind it (its write in the check stage) and a
repair two (its write in the decide stage). Nothing enters in these slots.
The key store asserts that no key RAM read meets a write.

Merge wait and latency
~~~~~~~~~~~~~~~~~~~~~~

The merge wait of an op is counted from the first cycle its lane could pop
it. We bounded it by an exhaustive search of the merge's states under the rate
contract (``dv/unit/port_ctrl/merge_wait.c``, ``make bounds``): transmit ops at
least 2 cycles apart, marks included, receive ops at least 3 cycles apart and
at most one every 3.41 cycles, one command of the port at a time, a command
after the previous one by 10 cycles and a key load by 17, and a repair offered
whenever the merge is free. The merge ranks receive first in both roles, so
the ONU's merge is the OLT's with DS and US swapped, and the same figures
hold for both. The ONU's transmit lane carries burst marks as well as
fragments, and each takes an op-queue entry, which the search's spacing of 2
cycles already covers.

* Without repairs a transmit op waits at most 2 cycles and a receive op 1.
* A repair's two empty slots delay the ops that arrive behind it by 2 cycles.
  The backlog they leave can keep the lanes busy while a key load that
  arrived in the same cycles reaches its age of 8, and the load, its bubble
  and a receive op then delay a transmit op once more. A transmit op waits at
  most 5 cycles and a receive op 2 (267,213 states).
* At most 4 transmit ops are accepted and not yet merged, and at most one
  receive op waits, so op queues of 4 entries stay enough and transmit never
  stalls on them.

The decision leaves ``1 + w + 7`` cycles after the op push, at most 13 for
transmit. From the first beat in cycle ``t``, a transmit decision is out by
``t + 15`` (``t + 12`` when no repair is involved). The CB generator offers
block 0 in the next cycle, the scheduler ranks it in the cycle after, and the
grant enters a pipeline in ``t + 18``, so the keystream scheduler keeps 5
cycles of slack for block 0 against its deadline ``t + 23``. This was 8
cycles before the check stage and 4 while the CB generator had a request
register. A receive decision is out by ``t + 12``, which leaves 8 cycles.
The 25G build's figures are under 25G build below.

The unit test measures waits at the contract's rates with repairs forced by
flips and a scrub read due every cycle, in both roles: transmit 3, receive 2,
decisions at most 11 cycles after the push. With the ONU's transmit lane
alternating burst marks and one-beat fragments at one packet every two
cycles, no receive op finds its queue full.

Scrub and repair wait
~~~~~~~~~~~~~~~~~~~~~

A scrub read or repair waits only while the merge is busy. Without commands
the lanes bring at most 0.79 ops a cycle, and the search finds at most 5 busy
cycles in a row. A waiting command also keeps them out. The search lets a
key load follow the previous command after 17 cycles, the time to write its
key words once that command is done. When the other commands of a port are
taken at least 11 cycles apart, the longest busy run is 19 cycles, and 26
for a repair, which also waits out the hold behind a key load. The register
block can start a command 10 cycles after the previous one was taken, when software
polls and writes at the bus's full speed. A port that is given commands that
fast without a pause, together with both lanes at their full contract rate,
can keep its scrubber waiting for up to 75 cycles. The specification
therefore states a wait of at most 80 cycles, where the plan had 64. The
unit test measured at most 13 cycles.

A pass takes ``258 max(N, 7)`` cycles with idle lanes, and at most
``258 (max(N, 7) + W)`` with the wait bound ``W`` of 80. A row with a repair
adds the repair's wait and its three merge cycles.

Area and timing
~~~~~~~~~~~~~~~

``make synth`` on the default build with the protection and its registers
gave 1,317,421 cells, 326,171 of them registers, and met the clock with 62 ps
to spare, the latest path still inside the keystream scheduler. That is
145,697 cells and 40,146 registers more than the last run under timing
below. The check RAMs in flops with their read muxes are most of it, about
4,100 registers a port.

``make synth SYNTH_TOP=lve_port_ctrl`` gives about 39,000 cells and 10,288
registers for one port, against 19,360 and 5,398 before. Alone the unit sits
at the edge of the clock in every run, before the protection too (3 ps to
spare). Its last runs met it with 11 ps and missed it by 2 ps, on paths that
the protection left alone: from the select stage into the switch
scheduler's write register, and the frame count increment of stage 1. The
read slot reaches the check RAM's read mux through the last address
multiplexer only, because the write address is chosen from flops, and the
merge takes a scrub read or repair on flops and lane states alone.

ONU build
---------

The ONU build is ``lve_top`` with ``LVE_CFG_ONU`` (wrapper ``lve_top_onu``):
role ONU, one port, one pipeline, one ONU context and 16 classifier rows. It
is the same RTL as the OLT builds. Each unit of one direction asks whether it
transmits or receives, and the answer swaps with the role.

============  ============================================  ============================================
unit          transmit                                      receive
============  ============================================  ============================================
intake        TREADY from the credits, every packet start   never stalled, contract rule when room runs
              takes an op-queue credit                      out, FIFO reserve of one
port control  the context's active slot, fails closed       key index with grace, RX_POLICY
merge         second                                        first
CB generator  never discards                                discards a request whose beat has left
scheduler     counted in the backlog, second on a tie       first on a tie, late requests dropped
combine       honours TREADY, faulty fragments dropped      TREADY ignored, flag or drop by policy
============  ============================================  ============================================

The intake takes two properties from its direction. Whether it transmits
decides the handshake and what happens when room runs out. A transmit input
holds TREADY low until every credit a packet start could need has room, so a
mark waits like a fragment and nothing is dropped for room. A receive input
is never stalled. It drops a fragment start that finds no room (class
contract, or init before the engine is ready), cuts a fragment with a null
terminator when a later beat finds none, and discards a mark without room.
The line direction alone decides framing. On US the frame tracker opens
burst windows, applies check 4 and fills ``burst_valid`` and ``burst_onu``
for check 6. So the ONU's transmit lane is credit-paced and burst-framed, and
its receive lane is line-paced with frame marks only. A transmit lane takes
one beat per cycle and a packet start every two cycles, also for the first
packet of a burst after an idle gap. On the OLT the transmit lane keeps the
DS code as it was: an equivalence run of the old and new intake in the
default configuration (Yosys ``equiv_induct``, by hand) found DS equal and
US equal but for ``s_tready_o`` in reset, which is now the reset itself.

The receive TREADY is the synchronized reset, so it is low only in reset and
needs no flop. The top level asserts that it is high out of reset, and that
the TREADY input of a receive output is high.

The switch scheduler keeps each context's active slots and taken bits by
transmit and receive. The transmit take clears the old slot's fresh bit, and
the grace window, its end and its refusals belong to the receive direction.
The broadcast context is used on DS, which is the ONU's receive direction,
and its US half is taken by the existing rule on the US confirmed count.
Port control and the register block both refuse a command that names a
unicast ONU at or above ``CFG.onus``, so no such command reaches the
classifier or the switch scheduler.

The key store keeps the 9-bit row numbering of the OLT, so the code, the row
maps and the wrong-row guarantee are unchanged. Its unicast arrays hold only
rows 0 and 1 (2 x 128 key bits and 2 x 16 check bits, both flops by the
wrapper's rule), and the broadcast rows stay in flops. The valid, fresh and
poisoned bits are one flop per row. The scrubber walks rows 0, 1, 256 and 257
and counts a pass after four reads. The reuse guards keep two flop rows of
marks per direction beside the two broadcast marks. The classifier is 4 ways
of 16 rows in flops, addressed by the low four bits of each H3 hash, and
CMD_READ reports that row zero-extended. The zeroize sweep takes 2 cycles and
the clearing sweep out of reset 16.

``make synth SYNTH_TOP=lve_top_onu`` gives 177,108 cells, 43,966 of them
registers, and two ``fakeregfile_64x64`` macros (the transmit delay line),
and meets the 1.876 ns clock with 38 ps to spare by the synthesis tool's
estimate of the layout. Its latest path lies inside an AES round.

25G build
---------

The 25G build is ``lve_top`` with ``LVE_CFG_25G`` (wrapper ``lve_top_25g``):
an OLT of four ports on 16-byte beats and five pipelines. It is the same RTL
as the 10G builds. Inside the engine every beat type is 128 bits wide, and a
10G build uses the low half. Each unit takes its lanes from
``CFG.beat_bytes`` and stores only those, so the 10G builds keep the widths
and macros they had.

======================  ===================================  ===================================
unit                    8-byte beats                         16-byte beats
======================  ===================================  ===================================
intake                  a tick on every even beat            a tick on every beat
combine                 half a block a beat, the odd beat    a whole block a beat, byte ``j`` on
                        takes the low half from a register   lane ``j``
CB generator            decisions of 16                      receive decisions of 24
scheduler               queues of 2                          queues of 3
======================  ===================================  ===================================

The intake counts its beat position in 8-byte words, and a 16-byte beat
steps it by two. A beat then never sits on an odd word, so every beat ticks,
takes a ring credit and needs backlog room, and the 8-byte lines stay as
they were.

Storage
~~~~~~~

==================  ===================  ==================  ===========================
storage             transmit             receive             where
==================  ===================  ==================  ===========================
delay FIFO          64 x 155 bits        24 x 155 bits       3 macros; flops
keystream ring      64 x 128 bits        24 x 128 bits       2 macros; flops
fragment records    64                   24                  flops
decisions           16                   24                  flops, the keys apart
==================  ===================  ==================  ===========================

The receive sizes come from the densest legal traffic, 8-byte fragments at
the 25G contract, which start 18 packets in the 48 cycles before the first
one leaves. A CB generator keeps the keys of its decisions in a queue of
their own, because 24 whole decisions (5,232 bits) would pass the largest
array that stays in flops.

Merge wait and slack
~~~~~~~~~~~~~~~~~~~~

At 25G a transmit fragment that takes a beat a cycle has every block whose
beat came before its decision requested back to back, each with block 0's
slack. A transmit port-direction that loses a grant cannot take two in the
next cycle, so the lost cycle stays lost until its requests run dry. We
therefore took one cycle out of the path from the decision to the pipelines
(the CB generator's request register) in every build, and let a transmit op
that has waited more than 5 cycles go ahead of receive in the merge. The merge
ages the transmit head by its lane's recent pushes. The head has waited
more than 5 cycles exactly when the lane holds more ops than it took in the
last 6 cycles, which holds for a wait of any length, so a head held behind
commands or a closed merge keeps its rank. Under the
10G contract a transmit op never waits that long, so the 10G builds merge as
before.

The merge search (``dv/unit/port_ctrl/merge_wait.c``, ``make bounds``) takes the
25G receive contract as a bucket of line bytes with receive ops at least 2
cycles apart, and keeps a repair offered whenever the merge is free and
commands at their fastest spacing.

======  =================================  ========  =======  ==========  =========
build   merge rule                         transmit  receive  op queue,   states
                                                              tx and rx
======  =================================  ========  =======  ==========  =========
10G     receive first (release 1.2)        5         2        3, 1        267,213
10G     transmit after more than 5 cycles  5         2        3, 1        267,213
25G     receive first                      8         2        5, 2        5,388,011
25G     transmit after more than 5 cycles  7         3        4, 2        5,369,501
======  =================================  ========  =======  ==========  =========

A decision leaves ``1 + w + 7`` cycles after its op push, and the block
enters a pipeline three cycles later, so block 0 keeps ``10 - w`` cycles of
slack against its deadline ``t + 23``.

======  =========  ==========  ===========  ===============  ==========
build   lane       merge wait  decision by  pipeline entry   slack
======  =========  ==========  ===========  ===============  ==========
10G     transmit   5           ``t + 15``   ``t + 18``       5
10G     receive    2           ``t + 12``   ``t + 15``       8
25G     transmit   7           ``t + 17``   ``t + 20``       3
25G     receive    3           ``t + 13``   ``t + 16``       7
======  =========  ==========  ===========  ===============  ==========

Under receive first the 25G transmit op would wait 8 cycles and its lane
would hold 5 ops, one more than the op queue of 4. A bound of 4 cycles in
place of 5 gives waits of 7 and 4, so 5 is the better choice.

Transmit backlog
~~~~~~~~~~~~~~~~

The backlog counts transmit blocks admitted and neither granted nor
cancelled, for all ports together, and a port admits a beat only while
``backlog + 2 P <= tx_backlog`` held in the cycle before. The 25G build keeps
``tx_backlog`` at 48, which leaves 40 blocks of room for its 4 ports. Every
deadline is its beat's input cycle plus 23, so earliest deadline first ranks
blocks by the cycle their beats arrived. A transmit head loses a grant only
when 5 heads of no later deadline are granted in that cycle, at most 4 of
them receive, so every lost grant also serves an older transmit block of
another port, and the backlog bounds how many such blocks there are. A port
alone that takes a beat a cycle holds at most 19 blocks, so it never meets
the room.

We found no closed bound that is both safe and loose enough for line rate,
so the value rests on a cycle model of the 25G keystream path
(``dv/unit/ks_sched/admission.c``, ``make bounds``). It models the intake's
admission, the tick and decision timing at the worst merge waits (7 and 3),
the CB generators, the scheduler's queues, its ranking, receive discards and
the backlog. Every transmit port offers a beat whenever it may, in fragments
of up to 1,024 beats, and every receive port sends as many blocks as its
window allows. The later rows also send transmit fragments that are clear or
taken as received (a header or descriptor error), which have no end by
length, so their decisions leave with the marked last tick. Each row is 4
seeds of 200,000 cycles, and ``make bounds`` gave the rows at 48.

=======  =============================================  =====  ======  =======  ========
backlog  stimulus                                       least  tx      least    least tx
                                                        tx     misses  rx       share
                                                        slack          slack
=======  =============================================  =====  ======  =======  ========
48       4 transmit ports, receive at full rate         2      0       3        0.844
48       the same, receive paused at random             3      0       6        0.943
48       receive bursts on all 4 ports, timed to        2      0       3        0.965
         transmit fragment starts
48       the same, fragments of at most 32 beats        2      0       3        0.678
48       the same, fragments of at most 8 beats         2      0       2        0.566
48       1 transmit port alone, no receive              3      0       none     1.000
48       1 transmit port, receive at full rate          3      0       7        1.000
48       2 transmit ports, receive bursts               3      0       6        1.000
48       4 ports, receive bursts, 20 % clear and 20 %   3      0       4        0.973
         taken as received
48       4 ports, receive bursts, fragments of at most  3      0       3        0.552
         4 beats, 50 % taken as received
48       4 ports, receive at full rate, fragments of    3      0       5        0.538
         at most 2 beats, 60 % taken as received
48       1 transmit port alone, fragments of at most    3      0       none     0.800
         2 beats, 80 % taken as received
48       the row before, with a decision taken as       -47    109,656 none     0.686
         received waiting for the next record
88       4 ports, receive bursts                        0      0       1        0.995
96       4 ports, receive bursts                        -1     45,851  0        0.997
=======  =============================================  =====  ======  =======  ========

Slack is the deadline less the pipeline entry cycle, so a value below 0 is a
miss. At 48 no transmit block missed, no receive block was discarded, and a
port took at least 0.53 beats a cycle with all 8 port-directions loaded,
against its line rate of 0.37. A pairing in which the decision of a fragment
taken as received leaves only in a cycle of its own, once the next record's
tick is at the head, puts a port a cycle behind per such fragment, and the
model finds misses with it (the row of slack -47, and 207 misses with 4
ports and 60 % of them). ``make bounds`` requires those misses, so that the
model keeps the power to see that fault. The search is not a proof, which the README
lists.

Queues and sustained rates
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ===============  ===============  ===========================================
queue                      10G builds       25G build        sustained rate
=========================  ===============  ===============  ===========================================
CB generator ticks         32 tx, 16 rx     64 tx, 24 rx     one tick in and one out a cycle
CB generator decisions     16 and 16        16 tx, 24 rx     one per fragment, one every 2 cycles
scheduler per              2                3                10G: two pushes in three cycles against one
port-direction                                               block every two beats; 25G: a push and a
                                                             grant every cycle, since a granted request
                                                             holds its entry one more cycle
op queues per lane         4                4                at most 3 and 1 (10G), 4 and 2 (25G)
ring                       32 tx, 16 rx     64 tx, 24 rx     a write, a consume and a free every cycle
=========================  ===============  ===============  ===========================================

Timing
------

``make synth`` synthesizes the default build at the ASAP7 slow corner (RVT,
SS) against ``syn/lve.sdc``. The run on the RTL of release 1.6.1 gave
1,337,373 cells, 335,437 of them registers, and 117 macros, and met the
1.876 ns clock with 74 ps to spare by the synthesis tool's estimate of the
layout. An earlier run with the build roles gave 1,296,727 cells and 98 ps,
with its latest path from the cycle counter of the register block into a
pending count of the keystream scheduler. Release 1.1 gave 1,296,013 cells and 92 ps, with its latest path
from the select stage of a port control pipeline into the read register of
the key store's check RAM. The layout build's timing after the router is under "Layout"
below.

Two runs on the way there missed the clock. With key store protection the
default build grew by about 158,000 cells, most of them the check bits of
the key rows in flops, and the estimate's port wires grew with the die. The
first run missed by 15 ps from a US TUSER input through the intake's
descriptor check into its drop register, because the check added the
fragment's offset and length and then compared the sum with the frame
length. The intake now takes that compare from the carry of one three-input
add. The next run missed by 67 ps from the switch scheduler's context
register into the poisoned bits of the key store, through the refusal rules
of a key load and the write decode of 258 slots. A load now sets its slot's
valid, fresh and poisoned bits from the key write registers, one cycle after
its check. The merge leaves the slot behind a load empty, so no op reads the
bits in that cycle, and a poisoning from an older read in that cycle is
overridden by the load, as before.

The area is dominated by the AES pipelines, the FIFOs of the CB generators
(which hold whole decisions with their keys), the record arrays and keystream
rings of the combine units, all in flops in the 10G builds, and the
statistics counters.

We synthesized the RTL before and after the statistics rebuild. The default
build comes from ``make synth``. Its netlist is flat and its cell report has
no figure per unit, so the statistics unit was synthesized alone at its
default sizes (8 ports) by the same recipe, ``make synth
SYNTH_TOP=lve_err_stats``. The default build after the rebuild also holds
the change to the delay line's side arrays (see the warnings below).

=======================  =============  =========  =========  ======
design                   RTL            cells      registers  slack
=======================  =============  =========  =========  ======
default build            before         1,155,064  287,777    92 ps
default build            after          1,158,774  286,025    77 ps
default build            release 1.0    1,171,724  286,025    65 ps
default build            clock gates    1,135,240  285,778    105 ps
default build            release 1.1    1,296,013  325,924    92 ps
default build            build roles    1,296,727  325,924    98 ps
``lve_err_stats`` alone  before         84,305     21,819     62 ps
``lve_err_stats`` alone  after          99,109     20,075     99 ps
``lve_err_stats`` alone  clock gates    81,856     19,708     55 ps
=======================  =============  =========  =========  ======

The rows "clock gates" come from the statistics counters on gated clocks
(193 gates in the default build), before key store protection, and the last
two default-build rows use the current ``syn/lve.sdc``, whose port delays
count from a register's clock pin and whose hold uncertainty is 10 ps. With
the gates the unit alone is 17,253 cells smaller than with the hold
multiplexers.

A third run of ``make synth`` on the earlier RTL with only the side-array
change gave 1,153,294 cells, 287,777 registers and 118 ps. The statistics
rebuild therefore adds 5,480 cells to the default build, against 14,804 in
the unit alone. We have not traced the difference. The flat build can
optimize across the borders of the unit, which a synthesis of the unit alone
cannot. The last row adds the reads of the flop RAMs and of the policy bits
that no longer warn (below) and the register-file mask drive of the layout,
which together cost 12,950 cells.

Layout
------

The layout build (2 ports, 2 pipelines) synthesizes to about 330,000 cells,
far more than the 40,000 up to which the requirements take a layout whole,
so we lay it out unit by unit. ``make pnr`` takes every unit through the
stock OpenROAD flow on ASAP7, at the WC and BC corners, from the one
``syn/config.mk`` and ``syn/lve.sdc``. ``make pnr-whole`` takes the whole
build through the same flow. ``PNR_UNITS`` narrows ``make pnr`` to a list of
units (``make pnr PNR_UNITS=port_ctrl``). Each run is synthesized on its own,
laid out, proved equal to its RTL by the equivalence check, and then checked
by ``syn/check_layout.py``.

A unit top in ``syn/units/`` wraps one unit with ``LVE_CFG_LAYOUT`` and its
own reset synchronizer, so that the reset reaches the unit as it does in the
engine and the port delays have a register of the unit to count from.
Arrays of structs become packed ports. A unit that serves one direction is
laid out in the direction with the larger build:

====================  =========  ==================================
unit top              direction  cells in synthesis, DS and US
====================  =========  ==================================
``lve_unit_intake``   US         2,408 and 2,712
``lve_unit_cb_gen``   DS         15,787 and 14,404
``lve_unit_combine``  DS         32,071 and 19,482 (only DS has the
                                 delay-line register files)
====================  =========  ==================================

The other unit tops are ``lve_unit_port_ctrl`` (merge, classifier, switch
scheduler, key store and reuse guards), ``lve_unit_ks_sched``,
``lve_unit_aes_pipe`` (one pipeline), ``lve_unit_err_stats`` and
``lve_unit_regs`` (the APB registers beside the self-test).

Flow settings
~~~~~~~~~~~~~

* The synchronized reset drives every register from one pin until placement
  buffers it, so its paths are set false up to placement
  (``syn/reset_untimed.tcl``) and timed again from then on
  (``syn/reset_timed.tcl``).
* Every port has a maximum and a minimum delay. They count from the clock at
  the first flop of the reset synchronizer (``-reference_pin``), because the
  neighbour's registers hang on the same clock tree as ours. Before the tree
  is built that pin sees the ideal edge.
* The clock uncertainty is 50 ps at setup and 10 ps at hold. Jitter does not
  move the two ends of a hold check apart.
* After the macros are placed, ``syn/macro_tracks.tcl`` moves each macro by
  less than one M5 pitch (48 nm) in x, so that its pin column lies midway
  between two M5 tracks. The halo stays at 2 um.
* Before pin access is computed (``PRE_GLOBAL_ROUTE_TCL``),
  ``syn/macro_pin_strips.tcl`` blocks V4 over the strip between each
  register file's pin edge and its own M4 obstruction, 100 nm deep over the
  full height of the macro. The router then reaches every pin on M4 from
  outside the macro. The depth is taken from the macro's LEF. The
  ``fakeram`` macros have no such gap and get no blockage.
* ``syn/hold_kinds.tcl`` counts the hold misses at BC by kind, after the clock
  tree and before the hold repair, into ``4_hold_kinds.rpt``.
  ``syn/final_figures.tcl`` writes slack per corner, unrouted nets, cells,
  hold buffers, macros and the core area into ``6_figures.rpt``.
* The register-file macros take their write mask from the write enable and
  their unused data columns from the top data bit. Constant pins each got a
  tie cell at the macro's pin edge, where some 1,160 of them crowded out pin
  access.

The layout check reads, for every run, the figures, the router's DRC report,
the hold kinds, the wall time, the final SDC and the final netlist. It fails
on a missing report or line, a line it cannot parse, negative setup or hold
slack (worst or total) at either corner, a router DRC violation, an unrouted
net, or a port without both a minimum and a maximum delay. It prints one row
per run, and the hold kinds below the table.

Router DRC at the register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Earlier runs of the whole build left 734 to 1,656 router DRC violations at
the pin edges of the ``fakeregfile_128x64`` macros, and extraction was refused
where some were shorts. We looked for the cause on the port control unit,
which holds six of them. Its first run left 272 markers, every one along the
pin edge of a single macro, on M4 (spacing, end of line, corner spacing and
67 shorts) against the macro's own ``VDD`` and ``VSS`` strips.

Both register files have their signal pins on M4 along one edge, 24 nm deep
(212 pins on ``fakeregfile_128x64``, 210 on ``fakeregfile_64x64``). Their M4
supply strips start 48 nm (128x64) or 96 nm (64x64) inside that edge, and
their M4 obstruction starts only 100 nm inside it. The router used the open
strip of M4 between the pins and the obstruction in two ways:

* Where an M5 track ran through a pin, it dropped a via straight from M5
  onto the pin, and the via's landing on M4 came within the spacing of the
  supply strip. Every macro that broke had an M5 track 5 to 11 nm inside its
  pin column. ``syn/macro_tracks.tcl`` centres every pin column between two
  tracks, which cured this kind.
* Where the channel in front of the pins was crowded, it came down from M5
  through a via inside the macro, 84 nm from its edge between two supply
  strips, and ran on M4 to the pin. Neither the track alignment nor a halo of
  up to 5 um cured this kind. On the RTL of release 1.1, before the
  blockage, it left 3 markers (1 short) in the port control unit and 6 (2
  shorts) in the whole build.

Two other settings did not help. With an 8 um halo (before the track
alignment) another macro of the port control unit broke, with 345 markers.
The macro-aware grid of the platform (``BLOCKS_grid_strategy.tcl``, with a
ring and 2 um of core margin) left 426 markers at one macro's pin edge.

``syn/macro_pin_strips.tcl`` now places a V4 blockage over the strip from
the pin edge to the macro's M4 obstruction (0 to 100 nm inside the macro,
the whole height). No V4 cut can then lie over the pin or the strip, and
every pin is reached on M4 from outside the macro. The blockage is added
before the global route, so that pin access sees it. It closes both kinds,
so the register files are still placed by the macro placer. The first run
of the port control unit with the blockage had no marker. A scan of the
routed DEF of every run on release 1.1 found no V4 cut inside a blocked
strip (6 register files in port control, 2 in combine and 16 in the whole
build).


Hold repair
~~~~~~~~~~~

A run of the whole build needed about 89,000 hold buffers out of 444,000
cells. On the port control unit the first run inserted 5,101 hold buffers,
the most that the repair allows (20 % of the cells), and left misses.
Counted at BC after the clock tree and before the repair, its hold misses
were:

========================  =====  ==========
kind                      count  worst (ps)
========================  =====  ==========
input to register         1,417  -176.98
input to macro            31     -41.01
register to register      2,401  -28.02
register to macro         28     -7.43
all                       3,877  -176.98
========================  =====  ==========

There were two causes:

* The port delays counted from the ideal clock edge. An input with a minimum
  delay of 25 ps then arrives long before the clock reaches the capturing
  register through the tree (155 ps at BC on the worst path), and every input
  path was padded by that much. The delays now count from the clock at a
  register of the unit.
* The clock uncertainty of 50 ps applied to hold as well. Register-to-register
  paths through a single fast cell missed by up to 28 ps at BC, as many with
  the tree held to 20 ps of skew as without. Hold now keeps 10 ps.

The tree was not at fault. It has up to 170 ps of skew on units with macros,
because it clocks the macros early, which costs setup but not hold. A tree
held to 20 ps of skew clocked the macros later than the registers and gave
nine register-to-macro misses of up to 5 ps, so the flow keeps the default
tree.

With both changes the port control unit had no hold miss at BC before the
repair on release 1.1, and 22 of at most -1.26 ps on release 1.2. The
buffers that remain pad the ends that meet hold by less than the 5 ps
margin, or miss at WC, and at most 1.7 % of a run's cells are hold buffers
(0.5 % in the whole build). The misses at BC before the repair on release
1.2:

============  ========================  =====  ==========
run           kind                      count  worst (ps)
============  ========================  =====  ==========
port_ctrl     register to output        22     -1.26
aes_pipe      input to register         97     -4.76
whole         input to register         42     -4.87
whole         register to macro         10     -4.25
============  ========================  =====  ==========

Results
~~~~~~~

The unit rows come from ``make pnr`` and the whole row from ``make
pnr-whole``, all on the RTL of release 1.6.1. Slack is after extraction of
the routed layout, in ps, the worst at each corner. Total negative slack is
0 in every run, and every net is routed. Wall time is that of the flow
alone, with 8 threads and one or two other layouts on the machine.

==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
run         cells    macros  setup WC  hold WC  setup BC  hold BC  DRC   hold  core area    wall
                                                                         bufs  (um^2)       (s)
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
intake      3,870    0       144.58    7.06     840.91    7.40     0     60    1,196.3      37
port_ctrl   44,063   11      194.63    17.23    825.37    12.72    0     481   29,803.9     83
cb_gen      16,816   0       418.16    44.28    962.70    19.86    0     0     5,772.6      39
ks_sched    12,035   0       465.60    18.79    972.43    10.18    0     77    3,436.0      35
aes_pipe    47,124   0       362.03    8.00     1,119.26  8.28     0     343   16,110.5     58
combine     35,778   2       461.39    38.61    1,005.50  16.43    0     56    13,504.3     50
err_stats   23,960   0       122.37    25.01    795.64    19.27    0     12    9,463.6      55
regs        9,583    0       232.58    10.92    698.35    8.33     0     107   2,977.6      42
mc          19,318   4       372.42    12.90    956.20    8.71     0     217   13,567.1     50
whole       422,013  30      211.41    5.36     641.10    4.76     0     3428  186,414.1    311
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====

Every run meets every criterion, and the layout check passed on all 9 units
and on the whole build. Before the hold repair the AES pipeline had 6 misses
at BC (input to register, the worst -1.45 ps) and the register unit 9 (the
worst -0.76 ps). The management unit's 4 macros are 3 for its 256 session
rows and the message buffer. The statistics unit holds the 49 clock gates of
the layout build, which the flow and the equivalence check take with no
setting of their own.

The whole build synthesized to 392,076 cells (met with 125 ps by the
synthesis estimate). Before the hold repair it had 54 hold misses at BC, all
input to register, the worst -12.37 ps, and the repair added 3,428 hold
buffers, 0.8 % of its cells. At most 1.6 % of a unit's cells are hold
buffers (the intake).

The equivalence check proved the routed whole netlist equal to its RTL in
the flat proof that ``make pnr-whole`` runs after the flow, with its 30
macros compared at their pins. ``make eq-hier`` proves the layout build in
parts as well: a synthesis of its own that keeps intake, CB generator,
combine, port control, scheduler, self-test and statistics as modules, with
the top's own logic proved with all 17 of their instances as black boxes
and each unit proved open with the others boxed. The AES pipeline, the
management unit and the register unit take type parameters, which the
reference writer cannot box, so they are open in every part. Every part
passed on the RTL of release 1.6.1 (1,808 s in all).

``make gate`` on the synthesized netlist and with ``GATE_NETLIST`` set to the
routed netlist of the whole build passed both runs on each: the random test
of ``test-top-layout`` (seed 3, 63,146 checks) and the reset check (9,363
checks).

The same targets on the RTL of release 1.1, with the blockage, also met every
criterion: the whole build with 396,650 cells, setup slack 192.07 ps at WC,
hold slack 12.20 ps at BC and 2,886 hold buffers, the units with at worst
153.72 ps of setup slack (port control) and 4.88 ps of hold slack (intake),
both at WC. Its routed whole netlist passed ``make gate`` with 63,761 and
8,350 checks.

Equivalence of the routed netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence check proved every routed netlist of the layout build equal
to its RTL, the macros compared at their pins, on the RTL of release 1.2 and
of release 1.1. Each unit took at most a minute (11 macros in port control,
2 in combine), and the whole build, with its 26 macros, about 3 minutes on
release 1.2 and about 10 on release 1.1, when the machine was more loaded
(``make pnr`` and ``make pnr-whole``, which run the check after the flow).

No reference holds an x. The reference writer makes an x-default from an
``if``/``else if`` chain whose branches cannot hold together and which keeps
the register when none holds. Earlier releases had such chains in
``count_q`` of ``lve_fifo``, ``pending_q`` of ``lve_ks_sched`` and the row
state and command registers of ``lve_sk_store`` (516 two-way selects in the
layout build's management unit), and the proofs took the x as a
don't-care. Each is now written as one enable with a select, with the same
priority in every state, and the EQ recipe fails before the proof when the
reference writer reports an x, so the proof never leaves a netlist value
free. The old and new RTL of the layout build's port control, CB generator,
scheduler and management unit, and of the ONU build's management unit, were
proved equal to each other's netlists.

ONU build
~~~~~~~~~

The ONU build (1 port, 1 pipeline, one ONU context, 16 classifier rows)
synthesizes to about 177,000 cells, so we lay it out unit by unit as well,
from the same ``syn/config.mk`` and ``syn/lve.sdc`` and to the same criteria.
``make pnr-onu`` runs every unit, ``make pnr-onu-intake`` and the like run
one, and ``PNR_ONU_UNITS`` narrows the list. The runs keep their own folders
(``synth-onu``, ``pnr-onu`` and ``eq-onu`` in the build folder).

The unit tops are those of the layout build. Each takes its configuration
from the macro ``LVE_UNIT_CFG``, which is ``LVE_CFG_LAYOUT`` unless the file
list defines it. The ONU runs read ``syn/units/lve_unit_onu.f``, which
defines it as ``LVE_CFG_ONU`` and then reads the RTL. The AES pipeline takes
no configuration, so its unit is the same in both builds and is not laid out
again.

A unit of one direction is laid out in the direction that is new or larger
for the ONU. The CB generator and combine tops take the transmit direction
of their configuration, DS in the layout build and US in the ONU build. The
intake stays on US in both, because the ONU's US intake is the one that
holds the transmit credits and the burst checks together.

====================  =========  ==================================
unit top              direction  ONU cells in synthesis, DS and US
====================  =========  ==================================
``lve_unit_intake``   US         2,367 and 2,666
``lve_unit_cb_gen``   US         14,404 and 15,787
``lve_unit_combine``  US         19,482 and 32,071 (only US has the
                                 delay-line register files)
====================  =========  ==================================

The rows come from ``make pnr-onu`` on the RTL of release 1.6.1, with the
same columns as the table above. The masked round unit is described under
"Layout units" below. The register unit's top brings the seed path to its
ports (``seeded_i``, ``seed_take_o`` and ``seed_o``), so that the KEY and
SEED registers and the management request stay in its netlist. The mask
generator (``rng``) is a unit of the ONU build alone.

==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
run         cells    macros  setup WC  hold WC  setup BC  hold BC  DRC   hold  core area    wall
                                                                         bufs  (um^2)       (s)
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
intake      3,857    0       188.49    6.08     845.82    7.65     0     35    1,196.3      37
port_ctrl   38,414   0       160.04    19.93    845.63    9.92     0     118   13,636.4     75
cb_gen      16,903   0       409.40    39.37    957.56    19.33    0     2     5,772.6      41
ks_sched    5,511    0       395.34    25.36    1,016.95  15.30    0     0     1,599.0      30
combine     35,778   2       461.39    38.61    1,005.50  16.43    0     56    13,504.3     59
err_stats   12,316   0       199.47    29.18    834.78    19.62    0     6     4,788.8      36
regs        9,039    0       216.71    11.98    662.25    7.98     0     119   2,803.4      33
mc          154,513  1       271.82    1.34     970.02    5.22     0     3012  45,083.2     123
mask_round  206,375  0       241.06    8.44     1,013.91  10.48    0     3711  49,149.6     160
rng         63,029   0       961.62    51.44    1,191.96  16.40    0     214   24,110.9     70
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====

Every run meets every criterion, and the layout check passed on all 10
units. The masked round had 1,208 hold misses at BC before the repair, the
management unit 850 and the register unit 27, all from inputs to registers
(the worst -17.71 ps, -22.08 ps and -1.33 ps), and at most 1.9 % of a
unit's cells are hold buffers (the management unit, whose masked core makes
it about ten times the size of release 1.4's). Its hold slack at WC is the
smallest of every run, 1.34 ps. The management unit's one macro is the
message buffer, because its one session row is kept in flops. Port control
has no macro, because its RAMs are small enough for the flop form of the RAM
wrappers. The combine unit synthesizes to the same netlist as the layout
build's DS combine unit, because the transmit sizes of both roles are equal,
so its row repeats that one. The CB generator differs from the layout
build's DS one only in the direction bit of the counter block.

The equivalence check proved every routed netlist equal to its RTL, with no
x in any reference.

25G build layout
~~~~~~~~~~~~~~~~

The 25G build synthesizes to about 823,000 cells, so its units are laid out
one by one as well, from the same ``syn/config.mk``, ``syn/lve.sdc`` and unit
tops, to the same criteria. ``make pnr-25g`` runs every unit and
``PNR_25G_UNITS`` narrows the list. The runs read ``syn/units/lve_unit_25g.f``,
which defines ``LVE_UNIT_CFG`` as ``LVE_CFG_25G``, and keep their own folders
(``synth-25g``, ``pnr-25g`` and ``eq-25g``). The AES pipeline is the layout
build's and is not laid out again. The CB generator and combine tops take the
transmit direction (DS), whose delay FIFO and ring go to 5 register files,
and the intake stays on US, whose window contract and 24-entry storage are
new.

The rows come from ``make pnr-25g`` on the RTL of release 1.6.1, with the
same columns as the tables above. The register unit's die is sized at 30 %
utilization (``syn/pnr.mk``), because at the default 40 % its 2,789 ports
found only 2,536 pin positions on the die's edge.

==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
run         cells    macros  setup WC  hold WC  setup BC  hold BC  DRC   hold  core area    wall
                                                                         bufs  (um^2)       (s)
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====
intake      4,386    0       208.39    7.20     863.69    6.81     0     75    1,330.6      38
port_ctrl   44,063   11      194.63    17.23    825.37    12.72    0     481   29,803.9     85
cb_gen      19,819   0       420.05    42.92    961.15    17.33    0     0     6,839.4      46
ks_sched    36,061   0       184.58    18.45    830.97    12.05    0     220   10,867.4     62
combine     20,743   5       320.77    30.36    1,033.93  17.45    0     18    9,985.4      46
err_stats   48,544   0       137.69    22.76    800.46    16.30    0     63    19,117.8     60
regs        12,255   0       172.79    9.36     643.06    4.99     0     157   4,935.6      34
mc          22,542   7       354.25    13.46    989.30    10.98    0     89    20,100.7     44
==========  =======  ======  ========  =======  ========  =======  ====  ====  ===========  ====

Every run meets every criterion, and the layout check passed on all 8
units. Only the register unit had hold misses at BC before the repair (60,
from inputs to registers, the worst -3.62 ps), and at most 1.7 % of a
unit's cells are hold buffers (the intake). The management unit's 7 macros
are 6 for the 512 session rows and the message buffer. The equivalence
check proved every routed netlist equal to its RTL, with no x in any
reference.

Synthesis warnings
------------------

The log of ``make synth`` on the default build prints no warning. Three
reads used to warn that an index could pass the end of an array whose size
is not a power of two, although none leaves its range in operation:

* The side arrays of the US delay line (the first-beat flag and the record
  number of each entry) are read by constant index.
* A flop RAM whose depth is not a power of two (the 24-entry US delay RAM in
  ``lve_ram_1r1w``) is read through an AND-OR tree of address compares.
* ``lve_port_ctrl`` reads the US policy bit of the decided class from a copy
  of the policy widened to every class code.

Protocol models
---------------

Two Murphi models are run by ``make model``, outside CI. Each file goes
through the C preprocessor first, and a model with variants in
``dv/murphi/models.mk`` runs once per variant.

``lve_protocol.m`` checks the rules of one context with no pipeline. A DS
fragment, a US fragment, a frame mark, a key load, an announcement and a
zeroize each act atomically, and frame marks carry any count, so corrupted
marks and restarts are included. It checks that no counter block is used
twice under one key (keys are named by slot and a generation bit, so loads
never run out), that DS never uses a retired key, that a US fragment uses the
old slot only inside the grace window, and, in the liveness variant, that a
new key can always be loaded again without a zeroize. The liveness check
found the half-taken switch of review row S1 when the lazy take is removed.

==================================  ====================================  ===========  ======
variant                             size                                  states       time
==================================  ====================================  ===========  ======
no US traffic, no zeroize,          frame counts 0 to 3, switch frames    1.3 million  2 min
liveness                            0 and 1
US traffic, no zeroize              frame counts 0 to 2                   0.8 million  10 s
zeroize, no US traffic              frame counts 0 to 2                   2.6 million  25 s
==================================  ====================================  ===========  ======

All variants use two slots, one block index per frame and a grace of one
frame. The model leaves out the classifier, the error classes of the intake,
the skip-candidate confirmation by fcnt_low and every timing question. US
traffic and zeroize together, or liveness with either, run past five minutes.

``lve_pipeline.m`` runs ``lve_port_ctrl`` cycle by cycle: the two op lanes and
the command input, the merge with its command age and key-load bubble, the
classifier answer at stage 3 with the bubble after a row write, the context
RAM of the switch scheduler, the key valid and fresh bits, the key RAM and the
two reuse guards, each with its pending and last write registers and
read-before-write RAMs, and the zeroize sweep. A reference holds the
protocol rules and is applied to every op and command in merge order as it
leaves the decide stage, which gives the same results as applying them at the
merge. We check that:

* every decision (action, class, key index and key) and every command result
  equals the reference;
* no DS fragment leaves in clear that the rules encrypt, and none is encrypted
  with no key, a retired key or another slot's key;
* no counter block is used twice under one key;
* a US fragment uses the old slot only inside the grace window;
* a key read never meets a key write, an aged command is taken at once, and
  a command in flight is always in the pipeline or its sweep.

=====================  ==================================  ==============  ======
run                    size                                states          time
=====================  ==================================  ==============  ======
plain                  3 requests in flight, no            5.0 million     2 min
                       classifier commands or zeroize
IN_FLIGHT=2,           2 requests in flight, classifier    5.7 million     2 min
CLS_COMMANDS, ZEROIZE  insert, delete and modify, zeroize
=====================  ==================================  ==============  ======

Both runs use one ONU with one port ID, two slots, frame counts 0 and 1 (only
1 is confirmed), a grace of one frame, one-block fragments at block index 0
and lanes of depth one. Times are with eight threads on a loaded machine.

The pipeline model leaves out:

* the broadcast context and a second ONU, so the forwarding compares between
  contexts are not exercised (``PORT_IDS=2`` adds them);
* frame counts that go down after a switch (``FRAMES=2``), which a hazard
  needs that loses a take written back one cycle before the other direction
  reads the context. Such a run finds that fault in under two minutes, but the
  full two-frame space does not finish within five;
* more than three requests at once, so the command age of 8 cycles is never
  reached, and a queue depth above one;
* the classifier rows, ways and stash, which are replaced by one entry per
  port ID with its update at stage 2 (the classifier bench covers its
  forwarding);
* the reset sweep, key index 0 and 3 on US, burst owners other than the
  fragment's own ONU, intake errors other than an unconfirmed frame, and
  fragments confirmed by the first fragment of a skipped frame;
* the US drop policy (flagging only) and the decision and response output
  registers.

Management crypto unit
----------------------

``lve_mc_unit`` holds the session keys and computes every AES-CMAC of the
derive and MIC commands. It shares nothing with the fragment path. The
register block hands it one command at a time as an ``lve_mc_req_t`` with
every argument already checked, and takes back one ``lve_mc_rsp_t`` per
command (two for a MIC command aborted by a zeroize).

::

   req_i -> lve_cmac (u_cmac) --store requests--> lve_sk_store (u_sk_store) -> ecc_o, scrub_pass_o
              |  ^     |                              u_ram: session rows, 144 bits
              |  |     +--rows--> u_buffer (256 x 64) <-- register block, while unlocked
              v  |
            lve_aes_core (u_core): one lve_aes_round (lve_mask_round when masked), two cycles a round

The unit has four parts:

* ``lve_cmac``, the sequencer. It takes the command, asks the store for the
  session key, runs the CMAC steps on the core, fetches message rows and
  builds the response. It also runs the self-test and the buffer clear out of
  reset.
* ``lve_aes_core``, an iterative AES-128 encryption core built from one
  ``lve_aes_round``. The round's constant and final flag are inputs, so the
  pipelines tie them to constants and synthesis folds them, while the core
  steps them.
* ``lve_sk_store``, the session-key store with its scrub.
* ``u_buffer``, the message buffer, one ``lve_ram_1rw`` of 256 rows of 64
  bits, which the wrapper builds as one ``fakeram_256x64`` macro. Row ``r``
  holds message bytes ``8r`` to ``8r + 7``, byte ``8r`` in [63:56].

Storage
~~~~~~~

=========  ========================  ==============================================
build      session rows (144 bits)   built as
=========  ========================  ==============================================
default    1,024                     12 ``fakeram_256x64`` (4 x 3), 4 rows in flops
layout     256                       3 ``fakeram_256x64``, 1 row in flops
smoke      128                       3 ``fakeram_256x64``, half used
25G        512                       6 ``fakeram_256x64``, 2 rows in flops
ONU        1                         144 flops
=========  ========================  ==============================================

A row is the key store's codeword, padded to 192 bits across three macro
columns. The last address of every macro row is kept at zero for clearing
the macro outputs (see the session-key store below), so the rows that would
sit there (255, 511 and so on) are held in flops. The message buffer adds one more ``fakeram_256x64`` in every build.
The sequencer holds four 128-bit registers of key material (the key in use,
L, the next message block and the derived key in the response) and the core
three more (input state, input key, result) besides the round's own.

AES core
~~~~~~~~

A start loads ``block ^ key`` and the key into the input registers. The round
takes them in the next cycle and then its own output every second cycle,
with the round constant stepped and the final flag raised for the second half
of round 10. The result register is loaded 21 cycles after the start, and
``done_o`` is high in the cycle after that, 22 cycles after the start. The
result stays until the next start or clear, so the sequencer uses it as the
CBC chaining value and a start in the ``done_o`` cycle costs nothing. Every
block may bring its own key, because the round key is expanded alongside the
state.

The round is held at zero whenever the core is idle. A clear zeroes the input,
result and round registers at the next edge.

Sequencer
~~~~~~~~~

Every command begins with one store request, issued in the cycle after
``req_valid_i``: a write for a session-key load, a read for a derive or MIC
command and a zeroize for a zeroize. A load or a zeroize ends with the store's
response. A read that finds no valid row or a poisoned one ends the command
with no session or SK uncorrectable. A clean or corrected read gives the
session key ``SK``, and the core then runs these blocks, each started in the
cycle that the one before it is done:

=============  ===============================================  ========================
command        blocks                                           uses
=============  ===============================================  ========================
derive         ``L = AES(SK, 0)``,                              K1
               ``Kd = AES(SK, (0x01 || C) ^ K1)``
MIC            ``L = AES(SK, 0)``,                              K1, then K1 or K2 of Ki
               ``Ki = AES(SK, (0x02 || 0^15) ^ K1)``,
               ``L' = AES(Ki, 0)``, the header ``H``, then
               one block per 16 message bytes, the last XORed
               with K1 when complete and K2 when padded
=============  ===============================================  ========================

Only L is kept, and K1 and K2 are doubled from it in the cycle they are
used. For a message of 0 bytes ``H`` is the last block and takes K1.

While the core works, the fetch reads the two rows of the next message block
into the message register, one row a cycle, and pads the last block (0x80
after the last byte, zeros after that) as it arrives. The second row of a
last block of 8 bytes or fewer is not read, and neither is any row past the
message. A block is therefore ready long before the core wants it, and each
block costs one core time of 22 cycles.

Measured from ``req_valid_i`` to ``rsp_valid_o`` with the store as built and
no scrub step in the way:

==================  ================================  =======================
command             cycles                            budget
==================  ================================  =======================
session-key load    4                                 14
derive              50                                55
MIC, ``n`` bytes    ``95 + 22 * ceil(n / 16)``:       ``118 + 24 *
                    95 at 0, 161 at 48, 2,911 at      ceil(n / 16)``
                    2,048
zeroize             ``ONUs + 3``                      ``ONUs + 6``
==================  ================================  =======================

The budgets are those of the specification less the 2 cycles that the
register block takes from the CMD write to ``req_valid_i``.

A store request that meets a scrub step waits for it and adds at most 4
cycles. The store holds its scrub from the cycle after ``req_valid_i`` until
the response, through ``scrub_hold_i``.

Abort
~~~~~

A zeroize request while a MIC command runs aborts it in the same cycle. The
aborted response follows in the next cycle, and every key, subkey, message and
core register is cleared at that edge. The zeroize request is raised at once.
If the MIC command's store read is still waiting or has been taken, the
zeroize queues behind it, and the read's response is dropped, so the store
still sees one request at a time. A zeroize
that arrives in the cycle of the MIC command's own response is a new command,
and the MIC command keeps its result.

Clearing
~~~~~~~~

At the end of every command, on an abort and after the self-test, the
sequencer clears the core and its own key, L, message and request key
registers, in the cycle that registers the response. They are therefore zero
from the response cycle on and whenever ``busy_o`` is low. The response's key
and MIC fields are zero outside the response cycle. Assertions in
``lve_cmac`` and ``lve_mc_unit`` check both.

Self-test and buffer clear
~~~~~~~~~~~~~~~~~~~~~~~~~~

Out of reset the sequencer runs RFC 4493 examples 2 and 3 under their common
key: L, the 16-byte example with K1, and the three blocks of the 40-byte
example, the last padded and XORed with K2. These are five core blocks, about
115 cycles. At the same time the buffer is written with zeros, one row a
cycle, for 256 cycles, and the buffer is locked meanwhile.
``selftest_done_o`` rises when both have ended, 257 cycles after the reset is
released, with ``selftest_fail_o`` if either tag was wrong.

Session-key store
~~~~~~~~~~~~~~~~~

``lve_sk_store`` keeps the rows in one ``lve_ram_1rw`` of 144-bit codewords
(``u_ram``) and a valid and a poisoned bit per row in flops, cleared by
reset, so no RAM content is trusted before a write. A poisoning clears the
valid bit, so a row is empty, valid or poisoned, and a read looks at the
poisoned bit first. One encoder and one decoder serve the requests and the
scrub. The decoder works on the RAM's output and is registered, so the
write-back, the poisoning and the response all start from flops, and the
registered codeword and the captured write key are cleared once used.

==========  ======================  =============================================
request     cycle after acceptance  action
==========  ======================  =============================================
read        1                       row bits looked up, RAM read issued, or the
                                    row found empty or poisoned
\           2                       RAM output decoded (an empty or poisoned row
                                    is answered here)
\           3                       clean: answered with the key; uncorrectable:
                                    row poisoned and answered; corrected: the
                                    codeword written back
\           4                       corrected: answered
write       1                       encoded, injection mask applied, written,
                                    valid set
\           2                       answered
zeroize     0                       the port's valid and poisoned bits cleared
\           1 to ONUs               zero key's codeword written, a row a cycle
\           ONUs + 1                answered
==========  ======================  =============================================

A counted event appears on ``ecc_valid_o`` the cycle after the decision. The
scrub visits rows 0 to R - 1, one every ``max(N, 4)`` cycles, while it is
enabled, not held and no request is waiting, and a due visit that cannot
start keeps its row. The interval counter runs on while the scrub is held or
disabled, as in the key store's scrubber. A visit to an empty or poisoned row
costs nothing. A visit to a valid row reads in its cycle V, decodes in V + 1
and writes back or poisons in V + 2, with the request port closed in V + 1
and V + 2, so a step is 3 cycles and a request waits at most 2. The pass
pulse comes 3 cycles after the last row's visit, whether or not that row was
read, so with no request in between a pass takes exactly ``R * max(N, 4)``
cycles. After a zeroize the scrub goes on from its row.

No codeword stays on the RAM's read port after it has been decoded. In the
ONU build the flop array gives zero in every cycle without a read. In the
other builds the wrapper (``ZERO_ROW``) writes zero to the last address of
every macro in the first idle cycle out of reset, and reads that address in
every macro in the first idle cycle after each read. The store never uses
the RAM in DECODE, so the zero row is read there, after every command read
and scrub read alike, and no step or command takes longer. The rows that
fall on the zero address are flops with a read register that is also
cleared.

Masked S-box and round
----------------------

A masked build carries the AES state and round key in four shares, and every
S-box works on those shares without ever recombining them. We keep the AES
polynomial basis, so no basis change is needed around the S-box. The inversion
is split into two cubic power maps, ``x^254 = (x^26)^49``, because
``26 * 49 = 1274``, which is -1 mod 255. Zero maps to zero through both, as AES
requires.

Each power map is a product of three Frobenius maps of its input, which are
linear over GF(2), so each map is cubic in the input bits.

=====  =============  ==========================
layer  map            factors
=====  =============  ==========================
1      ``x^26``       ``x^2 * x^8 * x^16``
2      ``y^49``       ``y^32 * y^16 * y``
=====  =============  ==========================

Sharing of one layer
~~~~~~~~~~~~~~~~~~~~

Write the input as ``x = x0 ^ x1 ^ x2 ^ x3`` and the layer as
``f(x) = La(x) * Lb(x) * Lc(x)``. We use 14 triple products of three kinds:

* ``P_s``, the cube of the XOR of the three shares other than ``s``, one per
  share
* ``T(p,q)``, the cube of ``x_p ^ x_q``, one per pair of shares
* ``T(p)``, the cube of ``x_p`` alone, one per share

Expanding ``f(x)`` gives 64 terms ``La(x_i) * Lb(x_j) * Lc(x_k)``. A term with
three distinct indices sits in exactly one ``P_s``. A term with two distinct
indices sits in two of the ``P_s`` and in one ``T(p,q)``, and a term with one
index sits in three ``P_s``, three ``T(p,q)`` and its own ``T(p)``. Each term
is therefore counted an odd number of times, and the XOR of all 14 products is
``f(x)``.

The products are given to the output shares so that output share ``s`` never
uses input share ``s``.

============  ======================  ============  ========
output share  triple                  pairs         single
============  ======================  ============  ========
0             ``P_0``                 {2,3}         ``T(3)``
1             ``P_1``                 {0,3}         ``T(0)``
2             ``P_2``                 {0,1}, {1,3}  ``T(1)``
3             ``P_3``                 {1,2}, {0,2}  ``T(2)``
============  ======================  ============  ========

Each output share is one ``lve_mask_cube_share`` instance whose ports carry
only the three input shares it may see, lowest index first. Synthesis must keep
it as a hierarchy boundary, so that no optimization merges logic of different
shares. Inside, each term sums its shares and looks the sum up in a table of
the layer's power map, 256 values that the RTL computes at elaboration from a
GF(2^8) multiplier and the three Frobenius maps. A layer therefore evaluates
14 power maps. We first wrote each product as two multipliers in series (28
a layer). In a trial synthesis of one share module the table form took less
area and left several times the slack, and Verilator builds it as one lookup
where the multiplier form gave about 1 MB of C++ per S-box instance, so the
table form is what we ship. The function, the terms and the shares each
module sees are the same in both forms.

Refresh
~~~~~~~

The sharing above is correct and non-complete, but its output shares are not
uniform for a given value. The second layer, like the first, needs a uniform
input sharing for its non-completeness to hide the value, so we add a fresh
sharing of zero after each layer. With the three refresh bytes ``r0``, ``r1``
and ``r2`` of ``refresh_i``, output shares 0 to 2 take ``r0``, ``r1`` and
``r2`` and share 3 takes ``r0 ^ r1 ^ r2``. Any three output shares are then
uniform and independent of the value.

An S-box takes 24 refresh bits a cycle. The same 24 bits refresh layer 1 of the
block entering stage A and layer 2 of the block in stage B, which are different
blocks and end in different registers. A round takes 20 x 24 = 480 bits
(``REFRESH_W``), with S-box ``j`` on bits ``24j + 23`` down to ``24j``.

S-box timing
~~~~~~~~~~~~

``lve_mask_sbox`` computes layer 1 and its refresh from ``share_i`` into
``layer_q``, four share bytes cleared by ``clear_i`` and without reset. Layer 2,
its refresh and the affine map follow ``layer_q`` combinationally, so
``share_o`` in cycle ``t + 1`` is a sharing of ``S(x)`` for the shares given in
cycle ``t``. The affine map acts on every share, and its constant 8'h63 goes
into share 0 only.

Masked round
~~~~~~~~~~~~

``lve_mask_round`` has the two stages, valid latency, byte order and clear of
``lve_aes_round``. Stage A only routes bytes into the 20 S-boxes (the 16 state
bytes, then RotWord of key word 3) and registers the key shares, the round
constant and the tag beside the S-boxes' layer registers. Stage B runs layer 2
and the affine map inside the S-boxes, then ShiftRows, MixColumns (skipped when
``final_i`` is set), the key step and AddRoundKey, each on one share at a time.
The round constant enters share 0 of the substituted key word in stage B.

A cleared S-box register holds shares of zero, whose image is a sharing of
``S(0)`` rather than zero. To give the same stage B contents as the unmasked
round, we register ``clear_i`` in ``cleared_a_q`` and load zero into the stage
B registers in the cycle after a clear. ``cleared_a_q`` is control state and
resets low, so a clear taken only while in reset does not reach stage B. The
core holds the clear until a start, and the pipeline never clears, so
neither depends on it.

================================  ==========================  =====  =========================
register                          width                       reset  content
================================  ==========================  =====  =========================
``g_sbox[j].u_sbox.layer_q``      4 x 8, j = 0 to 19          none   layer 1 shares of S-box j
``key_a_q``                       4 x 128                     none   key shares
``round_const_a_q``               8                           none   round constant
``tag_a_q``                       ``tag_t``                   none   tag
``cleared_a_q``                   1                           low    stage A was cleared
``valid_a_q``                     1                           low    stage A valid
``state_b_q``                     4 x 128                     none   state shares out
``key_b_q``                       4 x 128                     none   round key shares out
``tag_b_q``                       ``tag_t``                   none   tag out
``valid_b_q``                     1                           low    stage B valid
================================  ==========================  =====  =========================

The round constant, tag, valid and clear flag are public. The linear steps sit
after the S-box layer register in stage B. If stage B is found too long, they
can move to the other side of the stage B register, since every linear step
works on each share alone.

Masked pipeline and core
------------------------

In a masked build (``CFG.masked``) every pipeline is an ``lve_mask_pipe`` and
the management core runs ``lve_mask_round``. Both keep the ports and the
timing of their unmasked forms, and take one more input, ``mask_rand_i``
(``lve_mask_rand_t``), from the engine's generator. With ``masked`` clear the
top level builds ``lve_aes_pipe`` and the core's unmasked branch as before,
and no generator.

Masked pipeline
~~~~~~~~~~~~~~~

The pipeline has the same stages as ``lve_aes_pipe``: one input stage, ten
masked rounds of two stages each with constant round constants and final
flag, and one output register, 22 cycles (``AES_LATENCY``) from input to
output.

The input stage splits the key and the counter block apart into four shares
each, with the entry masks of that cycle:

=======  ===========================================  ==========================
share    key                                          state
=======  ===========================================  ==========================
0        ``key ^ key[0] ^ key[1] ^ key[2]``           ``block`` with ``state[]``
1 to 3   ``mask_rand_i.key[0]`` to ``key[2]``         ``mask_rand_i.state[0..2]``
=======  ===========================================  ==========================

The key and state masks are independent. The first AddRoundKey is done share
by share after the input registers, at the first round's stage A input
(``first_state``), where share s of the state is the block's share s XOR the
key's share s. No net before those registers takes both a key bit and a block
bit, because the classic first-order target is the first round's input in
clear, ``block ^ key``, which an XOR of the two inputs ahead of the split
would drive with every counter block. This costs no register and one XOR
level in stage A. ``make cone`` checks on the synthesized pipeline and core
that no register's or output's cone starts at both a key input and a block
input. The split takes a zero key and a
zero block unless ``in_valid_i`` is set. We gate it because the grant
registers in front of the pipeline are not reset: after a reset under
traffic they still hold a key and a counter block, and the generator restarts
from its fixed value, so an ungated stage would split a live key every cycle
under known masks. With the gate, an idle input stage holds only the masks.
The assertion ``idle_input_zero_a`` checks that the input share registers
recombine to zero key and zero block whenever their valid flop is clear. It
leaves out the first edge after reset, because the share registers are data
registers and still load while the valid flop is held in reset, so a source
that holds ``in_valid_i`` high through reset is split once.

Every round takes ``mask_rand_i.refresh``. The round constant goes into
share 0.

Recombination
~~~~~~~~~~~~~

The stage B register of the last round holds the four shares of the finished
block, after the last round's ShiftRows and AddRoundKey. The output register
takes the XOR of exactly those four share registers. Nothing else is in the
cone of its input, so a glitch-extended probe on the recombination sees the
output block's shares and no S-box output share or round-key share. Had the
last AddRoundKey been placed after the share registers, one probe on an
output bit would see four S-box shares and four round-key shares at once,
which gives the last round key in clear. The output block leaves the
pipeline in clear in any case. The last round key has no use, and synthesis
removes its share registers.

Masked core
~~~~~~~~~~~

``lve_aes_core`` takes ``MASKED`` as a parameter. The control (step counter,
first step, done) is common to both branches, and the data path is a
generate branch, ``g_datapath``. In the masked branch ``state_q`` and
``key_q`` hold four shares. A start splits ``block_i`` and ``key_i`` apart
with the entry masks as in the pipeline, and the split takes zero outside a
start, so the key of a running command reaches no share between blocks. The
first step adds ``key_q`` to ``state_q`` share by share at the round's input,
as the pipeline does, so no net takes both ``block_i`` and ``key_i``. The
round is one ``lve_mask_round`` with the refresh bits of the cycle. At the
last step ``result_q`` takes the XOR of the round's output share registers
and nothing else. Those registers hold the shares of every intermediate
state of a block, so an ungated XOR tree would put each round's state in
clear on its wires every cycle. Each share is therefore ANDed with
``last_q``, a flop set only in the last step, and the tree sees zero at
every other step. The gate comes from a flop of its own, not from the
decoded step count, so that no glitch of the decode lets an intermediate
state through.

Every register is cleared after each command as before, and the assertions
on cleared and idle registers (``cleared_a``, ``idle_empty_a``) hold on the
shares. A new assertion, ``input_once_a``, checks that the input share
registers are zero outside the cycle in which the round takes them. A block
still takes 22 cycles from start to done. The CMAC chaining value, the
subkeys and the result are in clear, as the specification states.

``lve_mc_unit`` passes ``CFG.masked`` to the core as ``MASKED`` and its own
``mask_rand_i`` to it. ``lve_cmac`` holds no AES logic and is unchanged.

Random bits
~~~~~~~~~~~

The generator gives one ``lve_mask_rand_t`` of 1,248 bits every cycle:

=====================  =====  ===============================
field                  bits   use
=====================  =====  ===============================
``key``                384    masks of key shares 1 to 3
``state``              384    masks of state shares 1 to 3
``refresh``            480    24 bits for each of 20 S-boxes
=====================  =====  ===============================

Every round of every pipeline and the core take the same refresh bits in a
cycle, and every input stage takes the same entry masks. This is safe at
first order because no gadget ever sees two values masked or refreshed with
the same bits:

* In one cycle different rounds and different pipelines hold different
  blocks, and no combinational cone takes share registers of two rounds or
  of two pipelines.
* A block moves to a new stage every cycle, so it meets new bits at every
  stage. Its two S-box layers take the bits of two different cycles.
* Within one round the 20 S-boxes take disjoint slices of ``refresh``, and
  the entry masks are apart from them, because the S-box outputs meet in
  MixColumns and AddRoundKey.
* Two pipelines that start in the same cycle have equal shares 1 to 3 and
  share 0 of ``K_a ^ M`` and ``K_b ^ M``. Each share 0 alone is uniform, and
  no wire's cone holds both, since the pipelines are recombined only at their
  output registers, which hold clear keystream.

A second-order probe pair could combine the two share-0 registers of two
pipelines, which the first-order model does not cover.

Top level
~~~~~~~~~

With ``CFG.masked`` set ``lve_top`` builds one ``lve_rng`` (``g_rng``) and a
masked pipeline in every ``g_pipe[i].g_masked``. With it clear it builds the
plain pipelines in ``g_pipe[i].g_plain``, gives the management unit zero and
ties ``seeded_i`` of the register block low (``g_no_rng``).

==================  =====================  ===================================
signal              from                   to
==================  =====================  ===================================
``seed_take``       ``seed_take_o``, regs  ``lve_rng.seed_valid_i``
``seed``            ``seed_o``, regs       ``lve_rng.seed_i``
``seeded``          ``lve_rng.seeded_o``   ``seeded_i``, regs
``mask_rand``       ``lve_rng.rand_o``     every ``lve_mask_pipe``, the unit
==================  =====================  ===================================

``rand_o`` leaves a register inside the generator, and that register drives
every pipeline and the core. The engine's latency stays 48 cycles, because
the masked pipeline keeps 22.

The layout unit ``lve_unit_mc`` takes ``mask_rand_i`` through a register when
its configuration is masked (ONU). An unmasked unit keeps a single unused
``mask_rand_i`` pin and gives the unit zero.

Mask generator
--------------

``lve_rng`` gives every masked build its random bits. It is a set of 20
Trivium instances, each stepped 64 rounds a cycle, and a register stage that
carries the 1,248 bits of one ``lve_mask_rand_t`` to every pipeline and the
management core. A second, shadow set of 20 instances warms up from a new seed
while the running set keeps giving bits, and replaces it when the warm-up
ends. There is one generator per engine.

====================  ====  ===================================================
port                  dir   meaning
====================  ====  ===================================================
seed_valid_i          in    one cycle, loads ``seed_i`` into the shadow set
seed_i                in    128-bit seed, read only in the seed_valid_i cycle
seeded_o              out   the running set was warmed up from a seed since reset
rand_o                out   ``lve_mask_rand_t``, a register, new every cycle
====================  ====  ===================================================

Bits per cycle
~~~~~~~~~~~~~~

Each instance gives 64 keystream bits a cycle, so the set gives 1,280, of
which we use 1,248. Bit ``r`` of instance ``c`` in a cycle is keystream bit
``64k + r + 1`` of that instance, counted from 1 as in the cipher's
specification, where ``k`` counts the cycles since its set started giving
bits. The 1,280 bits are laid end to end, instance 0 lowest, and rand_o takes
bits 0 to 1,247. Bit 0 of ``lve_mask_rand_t`` is refresh bit 0, so:

===================  ==========  ==========================================
field                bits        instances
===================  ==========  ==========================================
refresh (480)        0..479      0 to 6, and bits 0..31 of 7
state masks (384)    480..863    bits 32..63 of 7, 8 to 12, bits 0..31 of 13
key masks (384)      864..1247   bits 32..63 of 13, 14 to 18, bits 0..31 of 19
unused (32)                      bits 32..63 of 19
===================  ==========  ==========================================

The 1,248 bits of a cycle are therefore 1,248 distinct keystream bits, and
no keystream bit is used in two cycles.

Key and IV
~~~~~~~~~~

The seed keys every instance, and the instance number makes the IVs distinct.
With ``K_j`` and ``IV_j`` numbered from 1 as in the specification, instance
``c`` takes:

* ``K_j = seed_i[128 - j]`` for ``j`` from 1 to 80 (seed bits 127 to 48);
* ``IV_j = seed_i[48 - j]`` for ``j`` from 1 to 48 (seed bits 47 to 0);
* ``IV_(48 + j)`` = bit ``32 - j`` of the 32-bit number ``c``, for ``j``
  from 1 to 32, so the number's most significant bit comes first.

The state is then loaded as the cipher prescribes (key in ``s_1`` to
``s_80``, IV in ``s_94`` to ``s_173``, ``s_286`` to ``s_288`` set, all else
clear) and run for 1,152 rounds before any bit is used.

Warm-up and swap
~~~~~~~~~~~~~~~~

A seed_valid_i cycle loads the shadow set and starts a count. The shadow set
then steps 64 rounds a cycle for 18 cycles (1,152 rounds). In the 18th of
those cycles a registered swap bit copies the shadow set's next state into
the running set in place of its own, so that the running set holds the warmed
state in the next cycle. The output register shows its first 64 bits a cycle
later, and seeded_o rises in that same cycle. A seed taken in cycle ``t``
therefore gives the new stream and seeded_o from cycle ``t + 20``. With the
take one or two cycles after its register write, that is at most 22 cycles
after the write, inside the specification's 24.

We swap by copy rather than by a select bit, so rand_o always comes from the
same registers and needs no select in front of the output register, and only
the running set needs reset values. The running set steps every cycle and
never stops, so the output goes on through a reseed without a gap. The shadow
set holds while it is idle, to save its switching power.

A seed taken in any of the 17 cycles before the swap cycle reloads the shadow
set and restarts the count, so the earlier seed never reaches the output. A
seed taken in the swap cycle itself does not stop the swap. The earlier seed
then reaches the output, and the new one starts its own warm-up. seeded_o
stays set through later reseeds, and only reset clears it.

Reset state
~~~~~~~~~~~

Out of reset the running set and the output register hold the state that a
fixed start seed would give once warmed up, so the stream out of reset is the
keystream of that seed from its first bit. The start seed is
``243f6a88_85a308d3_13198a2e_03707344`` (the first 128 bits of the fraction
of pi), so that no plausible software seed repeats it. The masks before
seeding are known, as the specification allows. The reset values are
computed at elaboration by the same step function as the logic. Because the
reset value of the output register is keystream bits 1 to 64 and the first
word after reset is bits 65 to 128, rand_o changes from the first cycle after
reset on.

The control registers (warm-up flag, step count, swap, seeded) and the
running set and output register have the asynchronous reset. The shadow set
has none, because it is loaded before it is read.

Timing
~~~~~~

In Trivium no new state bit reaches a tap within 65 rounds: the lowest taps
(``s_66``, ``s_162``, ``s_243``) sit 65, 68 and 65 places above the first
bit of their registers, so up to 66 rounds read registered bits only. In the
64-round step every tap of every round is therefore a window of the
registered state, and each of the 192 new state bits is one two-input AND
and a four-input XOR of registered bits. Each of the 64 output bits is a
six-input XOR. A new state bit of the running set then passes one 2:1
select (its own step or the shadow set's, on the swap bit) before its
register. The shadow set has a select between its step and the loaded seed,
and its hold, and the seed path holds no logic. An output bit goes straight
into the output register. No
path spans more than one step, and the instances share no logic.

A single state giving 1,248 bits a cycle would need about 20 such steps in
series. Keeping the instances apart, each one step deep, is what lets the
generator meet the clock.

Register block and seeding
--------------------------

``lve_apb_regs`` decodes the APB access, holds the configuration, interrupt and
snapshot registers and forms PSLVERR. Three submodules hold the rest:

==================  ===============================================================
module              contents
==================  ===============================================================
``lve_apb_cmd``     CMD checks and issue, the wait on the port and the management
                    unit, KEY0 to KEY3 and SEED0 to SEED3 with their written bits
``lve_apb_mc``      the management registers, the session-key counts and the
                    message buffer window
``lve_apb_ecc``     ECC_CTRL, ECC_INJECT and its arming, and the per-port counts
                    ECC_CORR, ECC_UNCORR, ECC_LAST and SCRUB_PASSES
==================  ===============================================================

Each submodule that owns addresses returns a hit, a writable flag and its read
word, and the register block folds them into its decode. Every write is judged
once, in ``lve_apb_regs``, and reaches the submodules only as ``write_ok``.

We moved the ECC registers out of ``lve_apb_regs`` unchanged to bring it back
under the size of the other units. The key store events and scrub passes are
still registered on entry to ``lve_apb_ecc``, and the per-port word is still
selected from PADDR in the setup phase, so every read and every interrupt bit
keeps its cycle. ``lve_apb_ecc`` gives the register block one corrected and one
poisoned pulse for IRQ_STATUS[14] and [15], and gives ``lve_apb_cmd`` the
injection settings for the arming of a session-key load.

=============================  ==========  ======================================
``lve_apb_ecc`` port           dir         meaning
=============================  ==========  ======================================
hit_o, writable_o              out         ECC_CTRL, ECC_INJECT or 0x100 to 0x17C
read_data_o                    out         ECC_CTRL, ECC_INJECT live, per-port word
                                           as it was in the setup phase
scrub_cfg_o, inject_o          out         to the port control units
inject_done_i                  in          a port's key load used its arming
disarm_i                       in          from ``lve_apb_cmd``, at an armed
                                           session-key load's end or an
                                           accepted zeroize CMD write
inject_*_o                     out         settings for a session-key load
ecc_valid_i, ecc_i             in          key store events, one per port
scrub_pass_i                   in          scrub passes, one per port
corrected_o, poisoned_o        out         a counted event of any port
=============================  ==========  ======================================

Line counts of ``lve_apb_regs``, counted as lines that are neither blank nor
only a comment:

=====================  ======  =====
count                  before  after
=====================  ======  =====
whole file             699     567
without assertions     642     551
=====================  ======  =====

Seeding
~~~~~~~

SEED0 to SEED3 exist only in a masked build. The register block maps the four
addresses when ``CFG.masked`` is set, and leaves them unmapped otherwise, so
every access to them ends with PSLVERR in an unmasked build as before. A read
returns zero and needs no protection. A write must be secure privileged and
carry PSTRB ``1111``.

Each word has a written bit, set by a write to it. A SEED3 write is accepted
only when the written bits of SEED0 to SEED2 are all set. Otherwise it ends
with PSLVERR and leaves the words and bits as they were, so a single word
written after a take can never reseed the generator.

An accepted SEED3 write stores its word like the others. In the next cycle
``seed_take_o`` is high for one cycle with the four words on ``seed_o`` (SEED0
in bits 127:96, seed byte 0 in bits 127:120), and the words and written bits
clear at the end of that cycle. We take the seed from registers to keep PWDATA
off the path into the generator's state. No APB access phase can fall in the
take cycle, because an access phase follows a setup phase. The generator's
24-cycle bound for STATUS[5] therefore has 23 cycles left after the take pulse.

==============  ====  ==================================================
port            dir   meaning
==============  ====  ==================================================
seed_take_o     out   one cycle, the cycle after an accepted SEED3 write
seed_o          out   the seed, valid with ``seed_take_o``
seeded_i        in    the generator's seeded output, tied low when unmasked
==============  ====  ==================================================

STATUS[5] is ``seeded_i`` in a masked build and zero otherwise. CONFIG[15] is
``CFG.masked``. VERSION reads 0x00010601.

Not seeded
~~~~~~~~~~

In a masked build, while ``seeded_i`` is low, ``lve_apb_cmd`` ends a key load
(5), a session-key load (8) or a derive (9) at its CMD write with result 19.
The check sits beside the bad argument check and wins over it, so the CMD
write of such a command is judged in this order:

#. PSLVERR: not ready, busy (except the zeroize that aborts a MIC command), or
   opcodes 5 to 11 without secure privileged access
#. not seeded
#. bad argument
#. the results of the port or the management unit

A command refused as not seeded takes the path of a bad argument at the CMD
write. CMD_STATUS shows done with result 19 in the next cycle and never shows
busy, IRQ_STATUS[13] is set, nothing is sent to a port or to the management
unit, and an armed injection stays armed. The key registers and their written
bits clear for a key load and a session-key load, and MC_RESULT records a
session-key load or a derive. An unmasked build never gives result 19.

Assertions
~~~~~~~~~~

* A take follows exactly an accepted SEED3 write that found SEED0 to SEED2
  written, lasts one cycle, and leaves the words and written bits zero.
* No SEED write is accepted in the take cycle, and the words hold between
  writes.
* A not seeded CMD write starts no request, clears the key words only for a
  key load or session-key load, and leaves CMD_STATUS done with result 19.
* In an unmasked build the SEED addresses never hit, no take is given and
  result 19 never shows.

Synthesis of the masked units
-----------------------------

A masked S-box computes each output share of its two cubic layers in an
instance of ``lve_mask_cube_share`` of its own, from the three input shares
other than its index. Synthesis sees only the function, and could merge the
logic of two share modules or pull a term across their ports while keeping
the function, which would undo the non-completeness. We therefore keep every
share module as a hierarchy boundary through synthesis, keep the masked
rounds from being retimed, and check the result on the netlist by the fan-in
cones of the share registers.

Keeping the shares apart
~~~~~~~~~~~~~~~~~~~~~~~~

- Every instance of ``lve_mask_cube_share`` stays a module of its own in the
  netlist, with the ports of its text, and no logic crosses its border. Each
  instance is built where it stands, and synthesis checks each kept module
  alone against its text after the build. The netlist holds the share
  modules as variants by parameter (eight in one S-box).
- The setting is ``SYNTH_KEEP`` in ``tools/tools.mk``, and it sits in the
  synthesis recipe itself, so it holds for ``make synth``, for every layout
  unit of ``make pnr`` and its variants, and for ``syn/mask.mk``. Setting
  ``SYNTH_KEEP`` empty gives the recipe of release 1.4.
- Retiming is off unless the recipe asks for it, and it does not, so no
  register of a masked round moves.
- In a build without masking the module is not instantiated. The unmasked
  pipeline unit (``lve_unit_aes_pipe``) gives the same netlist and the same
  cell table, byte for byte, with and without the setting
  (``make mask-unchanged``: 45,244 cells, 5,962 registers).
- The equivalence check proved the netlist of the masked S-box unit, with
  its kept share modules, equal to the RTL in 16 s.
- The layout flow reads the hierarchical netlist and flattens it. The check
  below holds on the routed netlist of the round unit as well
  (``make cone-layout``).

Cone check
~~~~~~~~~~

The check runs the fan-in query of synthesis (``tools/cone_check.tcl``) on
the finished netlist, read as it stands. For each share register it asks
for the start points of the cone at the register's D pin, and maps each
start to a register or a port. Packed share arrays are flattened in the
netlist, so bit 8s + b of a layer register and bit 128s + b of a state or
key register belong to share s. Two kinds of rule are checked:

- apart: the cone of output share s of a layer reaches no source register of
  share s, and reaches every other share. A cone that reaches none of the
  other shares fails too, so a pattern that finds the wrong registers cannot
  pass.
- only: every start of the cone is a source register, and all four shares
  are reached.
- entry: no endpoint of the pipeline or core unit (a register's data or
  asynchronous pin, or an output port) has both a key input bit and a block
  input bit among its starts. Every net reaches an endpoint, so no net
  carries the block XOR the key. The rule fails unless each of the 128 key
  bits and 128 block bits starts some cone.

================  ==================================  ==================================  =====
Rule              Registers checked                   Source registers                    Kind
================  ==================================  ==================================  =====
layer1            ``layer_q`` of every S-box          the registers in front of the       apart
                  (in ``lve_mask_sbox``)              round, ``in_state_q`` and
                                                      ``in_key_q`` of the round unit
layer2_state      ``state_b_q`` (stage B)             ``layer_q`` of every S-box          apart
layer2_key        ``key_b_q`` (stage B)               ``layer_q`` of every S-box          apart
recombine         first output register of            ``state_b_q`` of round 9            only
                  ``lve_mask_pipe``
entry             every endpoint of the pipeline      ``in_key_i`` and ``in_block_i``     entry
                  and core units                      (``key_i``, ``block_i``)
================  ==================================  ==================================  =====

For layer 1 the whole input share s is forbidden, not only the byte of the
S-box, which is the stricter rule. The S-box unit has the same two layer
rules on its own registers (``in_share_q``, ``u_sbox.layer_q``,
``out_share_q``). ``tools/cone_report.py`` judges the report. Any violation
fails ``make cone``, and so does an unparsed line, a cone with no start, a
rule that found no registers or another count than expected, a missing
report or an error in the run.

``make cone-bug`` makes two copies of the RTL in the build folder, each by
one sed expression. The first gives share 0 of ``lve_mask_cube`` its
missing share (share 1 XOR share 0 in place of share 1) and must fail the
layer rules in the S-box and round units. The second adds the key to the
block before the split in the pipeline and the core, the entry of release
1.5, and must fail the entry rule in both units.

Every rule holds on the netlists of the RTL of release 1.6 (``make cone``,
1 min 13 s with the netlists of ``make mask-synth`` in place), and ``make
cone-bug`` finds both test bugs:

==============  ===============  ==========  ============================  ==========================
Unit            Rule             Registers   Result                        With the test bug
==============  ===============  ==========  ============================  ==========================
S-box unit      layer1           32          holds                         8 registers in violation
S-box unit      layer2           32          holds                         8 registers in violation
round unit      layer1           640         holds                         160 (share 0 of every S-box)
round unit      layer2_state     512         holds                         128 (share 0)
round unit      layer2_key       512         holds                         128 (share 0)
pipeline unit   recombine        128         holds, 4 starts each, one     holds (entry copy)
                                             per share
pipeline unit   entry            24,150      holds, 128 endpoints see key  128 endpoints see both
                                 endpoints   bits and 128 block bits       (entry copy)
core unit       entry            9,382       holds, 128 and 128            128 endpoints see both
                                 endpoints                                 (entry copy)
==============  ===============  ==========  ============================  ==========================

A cone of layer 1 in the round starts at the three other input shares of
its byte (24 registers), at the clear input and at one refresh bit, or at
three for share 3, which takes the sum of the three refresh bytes. Every
output bit of the pipeline starts at exactly the four share registers of
that bit in round 9.

Timing
~~~~~~

Every unit is synthesized and timed as ``make synth`` does, with
``syn/lve.sdc`` at 1.876 ns and the ASAP7 RVT SS libraries, and passes if the
closing note of synthesis finds the clock met by its layout estimate. The
unit tops in ``syn/units`` put registers in front of the S-box and the round,
which stand for the stage B registers of the round before and for the
generator's output register, so both stages are timed from register to
register as in the pipeline.

Every masked unit, and the ONU's management unit with its masked core,
meets 533 MHz at the slow corner (``make mask-synth``, release 1.6.1):

========================  ==========  ===============================================================
Unit                      Slack (ps)  Latest path (start to end)
========================  ==========  ===============================================================
``lve_unit_mask_sbox``    +18         ``u_sbox.layer_q[8]`` to ``out_share_q[19]`` (layer 2)
``lve_unit_mask_round``   +13         ``g_sbox[13].u_sbox.layer_q[24]`` to ``state_b_q[297]`` (stage B)
``lve_unit_mask_pipe``    +68         ``g_round[5].g_sbox[3].u_sbox.layer_q[3]`` to
                                      ``g_round[5].state_b_q[385]`` (stage B)
``lve_unit_mask_core``    +5          ``u_round.g_sbox[0].u_sbox.layer_q[21]`` to
                                      ``u_round.state_b_q[108]`` (stage B)
``lve_unit_rng``          +371        ``swap_q`` to ``warm_count_q[4]``
``lve_unit_mc`` (ONU)     +23         ``u_core...g_sbox[11].u_sbox.layer_q[18]`` to
                                      ``u_core...u_round.state_b_q[47]`` (stage B)
========================  ==========  ===============================================================

Release 1.5's figures were +52 (S-box), +58 (round and pipeline) and +26
(management unit). The entry's extra XOR level sits in stage A of the
first round, and every latest path is in stage B, so the lower figures are
the synthesis of an otherwise equal stage B.

The two stages of the round are close to each other, and stage B is the
deeper one. Timed with ideal clocks and wires by fan-out alone
(``make mask-stages``, on release 1.5's RTL and not rerun), which reads
lower than the estimate above:

=============  =======  ===============  ======  =================================================
Unit           Stage    Slack (ps)       Levels  Worst path
=============  =======  ===============  ======  =================================================
S-box unit     A        +197             23      ``in_share_q[3]`` to ``u_sbox.layer_q[9]``
S-box unit     B        +84              25      ``u_sbox.layer_q[25]`` to ``out_share_q[6]``
round unit     A        +6               27      ``in_state_q[185]`` to ``g_sbox[7].u_sbox.layer_q[21]``
round unit     B        -12              33      ``g_sbox[8].u_sbox.layer_q[11]`` to ``state_b_q[294]``
=============  =======  ===============  ======  =================================================

Stage A holds layer 1 and its refresh. Stage B holds layer 2, its refresh,
the affine map, ShiftRows, MixColumns and AddRoundKey, six levels more than
stage A. The margin is small, so if the layout misses on stage B, the
linear steps after layer 2 are the ones to move behind the register. The
refresh and clear take the last two levels of each stage.

Figures
~~~~~~~

Each masked unit against its unmasked counterpart, all from
``make mask-synth`` (``make mask-figures`` prints the table). The unit tops
hold registers in front (input shares, refresh bits, the generator's output
register), so the registers of the S-box, round or pipeline alone are given
too.

======================  =========  =========  ==========  =============================================
Unit                    Cells      Registers  Area (um2)  Registers of the block alone
======================  =========  =========  ==========  =============================================
masked S-box            9,064      125        897         64 (32 layer, 32 output share)
unmasked S-box          165        16         22          8 (output)
masked round            197,185    3,735      19,679      2,209
unmasked round          5,350      846        760         568
masked pipeline         1,889,550  23,914     199,572     22,664
unmasked pipeline       45,244     5,962      6,453       5,960
masked core             137,587    4,596      16,105      not counted
generator               57,115     12,779     9,657       12,777
ONU management unit     145,504    6,205      18,049      6,203
======================  =========  =========  ==========  =============================================

The rows are release 1.6.1's (``make mask-synth`` on its RTL), the same as release 1.6's.

- The eight share modules of one S-box held 8,584 cells in release 1.5, about 1,070 each,
  so a masked S-box is some 8,900 cells against 150 for the unmasked one.
- A masked round is 37 times the cells of an unmasked round and a masked
  pipeline 42 times.
- The generator gives 1,248 bits a cycle (``MASK_RAND_W``): 384 of key
  masks, 384 of state masks and 480 refresh bits.
- Synthesis of the masked pipeline took 7 min 10 s on 4 threads of a loaded
  machine in release 1.6, with a peak of 6.4 GB. A first run was killed by the machine's
  memory limit while other jobs ran, so the pipeline should be synthesized
  when the machine has some 6 GB free.

Layout units
~~~~~~~~~~~~

The ONU build lays out one masked round as a unit (``mask_round`` in
``PNR_ONU_UNITS``, top ``lve_unit_mask_round``). The masked pipeline and the
management unit are synthesized and timed whole (``make mask-synth``), and the
management unit is also laid out as a unit, as in release 1.4.

The round unit went through the router on the RTL of release 1.6.1
(``make pnr-onu``, on 8 threads), and its routed netlist
was proved equal to its RTL:

=================================  ==========================
Figure                             Round unit
=================================  ==========================
cells after layout                 206,375 (3,711 hold buffers)
core area                          49,150 um2
WC setup, worst                    +241.06 ps
WC hold, worst                     +8.44 ps
BC setup, worst                    +1,013.91 ps
BC hold, worst                     +10.48 ps
unrouted nets, DRC violations      0, 0
layout, floorplan to final report  160 s
=================================  ==========================

Before the repair, 1,208 inputs to registers missed hold at BC by up to
17.71 ps, all of them repaired. The layout check passed, and the cone check
holds on the routed netlist as well (``make cone-layout``).
