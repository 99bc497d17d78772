Louver-ENC interface specification
==================================

Louver-ENC applies AES-128 in counter mode to the payload of every fragment
that crosses an OLT line card, in both directions of up to eight 10 Gb/s PON
ports or four 25 Gb/s ports.
It sits between the fragment builder and the header encoder downstream (DS),
and between header delineation and reassembly upstream (US). The framer units
on either side own the header check code, the frame timing and the burst map.
They hand the engine each fragment with its descriptor, and frame and burst
marks with the frame count and byte offsets.

The same RTL also builds the ONU side of the link, with one port and one key
context (see roles below). Every beat leaves exactly 48 cycles after it
entered, unless the transmit sink holds it. The engine classifies each fragment by port ID, selects its key slot,
builds every counter block itself, computes the keystream on shared AES
pipelines and XORs it onto the payload. This document states what is seen at
the ports and registers. It is the reference for the testbench and its model.
The frame layout, descriptor fields and counter-block map are our own and
claim no conformance to an ITU-T Recommendation.

Configuration and builds
------------------------

The top level ``lve_top`` takes one parameter ``CFG`` of type
``lve_pkg::lve_cfg_t``. Five builds are shipped, and a sixth configuration is
kept for lint, elaboration and tests.

=============  ====  ======  =====  =========  ====  ===============  =====  ==================================
build          role  masked  ports  pipelines  ONUs  classifier rows  beat   use
=============  ====  ======  =====  =========  ====  ===============  =====  ==================================
default        OLT   no      8      4          128   256              8 B    the 10G OLT product
layout         OLT   no      2      2          128   256              8 B    place and route
smoke          OLT   no      1      1          128   256              8 B    elaboration and a smoke test
smoke_masked   OLT   yes     1      1          128   256              8 B    tests of the masked option on an OLT
onu            ONU   yes     1      1          1     16               8 B    the ONU product (``lve_top_onu``)
25g            OLT   no      4      5          128   256              16 B   the 25G OLT product (``lve_top_25g``)
=============  ====  ======  =====  =========  ====  ===============  =====  ==================================

The 10G builds share every other field: 8 stash entries, a latency of 48
cycles, transmit and receive delay FIFOs of 64 and 24 beats, keystream rings
of 32 and 16 blocks, 64 and 16 fragment records, 16 decisions per CB
generator, 4-entry op queues and a transmit backlog of 48 blocks. The 25G
build has the same latency, stash and op queues, transmit and receive delay
FIFOs of 64 and 24 beats, keystream rings of 64 and 24 blocks, 64 and 24
fragment records, and 16 and 24 decisions per CB generator. Its transmit
admission is given under the rate contract.

The ``masked`` field is described under masking. It changes no output
beat, so a payload gives the same ciphertext with it on or off.

Roles
~~~~~

Each direction of a port either transmits or receives, and that depends on
the build's role.

====  ==================  =================
role  transmit direction  receive direction
====  ==================  =================
OLT   DS                  US
ONU   US                  DS
====  ==================  =================

* Transmit: the engine picks the key slot and reports the key index it used.
  The input has TREADY and is paced by the engine's credits, the output
  honours TREADY, and every faulty fragment is dropped or cut, so transmit
  fails closed. Transmit may backpressure.
* Receive: the descriptor's key index names the slot. The input is paced by
  the line and is never stalled, a beat with no room breaks the contract, and
  a faulty fragment is flagged or dropped by the RX_POLICY bit of its class.
* Framing follows the line direction in both roles. DS carries frame marks
  only, and US carries frame and burst marks, with the burst checks. So the
  ONU's transmit direction is burst-framed and its receive direction is not.
* The counter block's direction bit is the line direction in both roles, so
  an ONU's transmit keystream equals its OLT's receive keystream for the same
  key, frame and block.
* The broadcast context is used on DS only, in both roles.

A fragment provisioned as encrypted never leaves a transmit output in clear
or under a retired key. Where this document names a direction by its role,
the rule holds for both builds; where it says DS or US, it means the line
direction.

Ports
-----

One clock and one active-low asynchronous reset. ``P`` is ``CFG.ports`` and
every stream signal is an array over ports. ``W`` is the beat width in bits,
64 in the 10G builds and 128 in the 25G build, and ``W/8`` the TKEEP width.

==================  ====  ===========  =========================================
signal              dir   width        meaning
==================  ====  ===========  =========================================
clk_i               in    1            engine clock, 533 MHz
rst_ni              in    1            asynchronous reset, active low
s_ds_tvalid_i       in    P            DS input (OLT: from the fragment builder,
s_ds_tready_o       out   P            ONU: from header delineation)
s_ds_tdata_i        in    P x W
s_ds_tkeep_i        in    P x W/8
s_ds_tlast_i        in    P
s_ds_tuser_i        in    P x 64
m_ds_tvalid_o       out   P            DS output (OLT: to the header encoder,
m_ds_tready_i       in    P            ONU: to reassembly)
m_ds_tdata_o        out   P x W
m_ds_tkeep_o        out   P x W/8
m_ds_tlast_o        out   P
m_ds_tuser_o        out   P x 64
s_us_tvalid_i       in    P            US input (OLT: from header delineation,
s_us_tready_o       out   P            ONU: from the fragment builder)
s_us_tdata_i        in    P x W
s_us_tkeep_i        in    P x W/8
s_us_tlast_i        in    P
s_us_tuser_i        in    P x 64
m_us_tvalid_o       out   P            US output (OLT: to reassembly, ONU: to the
m_us_tready_i       in    P            burst-mode transmitter)
m_us_tdata_o        out   P x W
m_us_tkeep_o        out   P x W/8
m_us_tlast_o        out   P
m_us_tuser_o        out   P x 64
psel_i              in    1            APB4
penable_i           in    1
pwrite_i            in    1
paddr_i             in    12
pwdata_i            in    32
pstrb_i             in    4
pprot_i             in    3
prdata_o            out   32
pready_o            out   1
pslverr_o           out   1
irq_o               out   1            level interrupt, active high
==================  ====  ===========  =========================================

Every stream has TREADY in every build. On a receive direction the input's
TREADY is low only while the engine is in reset, and the sender need not look
at it. The output's TREADY input of a receive direction is not used and must
be tied high.

Streams
-------

Every stream is AXI4-Stream with beats of 8 bytes (10G builds) or 16 bytes
(25G build) and a 64-bit TUSER. Byte lane 0 (TDATA[7:0]) carries the first
byte. A packet is either a fragment or a mark.

* A fragment is one or more beats. Its first beat's TUSER holds the
  descriptor. Every beat but the last has TKEEP all ones, and the last has a
  contiguous low-lane mask with at least one lane set.
* A mark is a single null beat at a packet start: TKEEP zero and TLAST high.
  Its TUSER holds a frame mark or a burst mark.

TUSER of an input beat is read on the first beat of a packet only.

Descriptor
~~~~~~~~~~

========  =========  ==============================================================
bits      field      meaning
========  =========  ==============================================================
15:0      port_id    port ID
29:16     length     payload bytes, 1 to 16,383
48:30     offset     byte offset of the first payload byte in the frame, a multiple of 8
49        last_frag  last fragment of its frame-level packet, passed through
51:50     key_index  receive in: the header's key index. Out: the index used (0 clear, 1 slot A, 2 slot B, 3 reserved)
52        hdr_err    the framer found a header error
56:53     fcnt_low   low four bits of the frame count the framer placed the fragment in
60:57     err_class  output only, last beat: error class
61        err        output only, last beat: the fragment has an error class
63:62     reserved   zero
========  =========  ==============================================================

Transmit input ignores key_index. err, err_class and the reserved bits must be zero
on input and are ignored.

Marks
~~~~~

A frame mark starts a frame and a burst mark (US only, in both roles) opens a
burst within the current frame.

=====  ===========  ==========================================
bits   frame mark   burst mark
=====  ===========  ==========================================
63     0            1
47:0   frame count
18:0                burst offset, bytes
37:19               burst length, bytes
44:38               ONU that owns the burst
=====  ===========  ==========================================

Other bits are zero. A burst mark on a DS input is a descriptor fault of the
mark and is passed on unchanged with no other effect.

Output packets
~~~~~~~~~~~~~~

The output carries the same packets, in order, at the same latency, except
that dropped fragments never appear.

* Every beat of an output fragment carries the descriptor in TUSER[56:0], with
  key_index replaced by the index used. A flagged receive fragment uses no key and
  keeps the key_index it arrived with. TUSER[61:57] is zero except on the last
  beat, where err and err_class report the fragment's class.
* TKEEP is the input TKEEP of the beat. Output TDATA bytes outside TKEEP are zero.
* A mark leaves with TUSER as received (reserved bits zero), TDATA zero.
* A null beat that is not at a packet start ends a fragment that was cut (see
  errors). It has TKEEP zero, TLAST high, and TUSER as the last beat of its
  fragment.

Rate contract and backpressure
------------------------------

* Each input starts at most one packet every two cycles (the header word that
  precedes every fragment on the line).
* A receive input of a 10G build is paced by the line: at most one beat per
  8-byte line word (3.41 cycles at 10 Gb/s), and a fragment header takes one
  word slot with no beat. Receive is never stalled.
* A receive input of the 25G build is paced by a 25 Gb/s line, which carries
  5.86 bytes a cycle. A fragment header takes 8 line bytes and a mark 16, and
  a beat takes its payload bytes rounded up to a multiple of 8. Over any
  window of ``n`` consecutive cycles, the line bytes of the headers, marks and
  beats that arrive are at most ``(375 n + 2048) / 64``. The 32 bytes of
  slack let a framer that realigns payloads onto 16-byte beats bring two beats
  of one port a cycle apart. The smallest fragment, an 8-byte header and an
  8-byte payload, takes 16 line bytes, so 8-byte fragments can start every
  2.73 cycles.
* A transmit input takes up to one beat per cycle. Its TREADY is high only
  while the port's transmit delay FIFO, fragment records, op queue, decision
  queue, keystream ring and the engine's transmit backlog all have room.
  Every packet start takes an op-queue entry, marks included, because the
  ONU's transmit lane carries burst marks and can start a packet every two
  cycles. Because transmit credits are taken when a beat is accepted, every
  admitted transmit block meets its deadline.
* A transmit output beat waits past its release cycle only while its TREADY
  input is low.
* A receive beat that finds no room in its port's delay FIFO, record pool or
  ring breaks the contract. If it is the first beat of a fragment, the
  fragment is dropped (class contract). Otherwise the fragment is cut there
  with a null terminator (class contract) and its remaining beats are dropped.
  The beats that the intake drops after such a cut are counted under class
  contract, whatever the fragment's own class.
* A receive mark that finds no room, or arrives before the engine is ready,
  is discarded. Marks are never counted.

Frames and bursts
-----------------

Each port-direction tracks its frames from its own marks. The frame length in
bytes is a register per direction, sampled at each frame mark (524,280 before
the first), from 8 to
524,280 and a multiple of 8. A frame of that length holds a 125 us frame at
25 Gb/s (390,625 bytes).

Frame counts are trusted only when they follow. The tracker keeps the current
count ``cur``, whether the current frame is confirmed, and ``seq``, the count
that the previous confirmed sequence expects next. For a frame mark with count
``c``:

* The first mark after reset opens an unconfirmed frame, and sets
  ``cur = c`` and ``seq = c + 1``.
* Otherwise the frame is confirmed when ``c == cur + 1`` (a restart seen
  twice) or ``c == seq`` (the old sequence, after a single corrupted mark).
  Then ``cur = c``, and ``seq = c + 1`` if confirmed, else ``seq + 1``.
* An unconfirmed frame with ``c == seq + 1`` (seq before the update) is a
  skip candidate, the case of one lost mark. The first fragment of that frame
  that passes the header and descriptor checks and whose fcnt_low equals the
  low four bits of ``c`` confirms it, and sets ``seq = c + 1``. That fragment
  and later ones are treated as confirmed.

A fragment is a frame error when no frame mark has been seen since reset, when
its frame is unconfirmed, or when its fcnt_low differs from the low four bits
of ``cur``. Frame-error fragments touch neither switch state nor high-water
marks. Each direction's confirmed count can go down after a restart. Frame
counts step modulo 2^48, so a mark of 0 follows 2^48 - 1.

The framer sends a frame mark on both directions in every frame, with or
without a burst. On US, in both roles, a burst mark opens a burst window ``[offset, offset + length)``. The
burst is bad when no frame is open, when it starts before the end of the
previous good burst window of the same frame, or when it ends past the frame
length. A bad burst closes the open burst and leaves the end of the previous
good window where it was. A frame mark closes the open burst. A US fragment is a burst error
when no good burst is open, when it does not lie inside the burst window (a
truncated burst), or, after classification, when its port ID belongs to
another ONU than the burst's owner or to the broadcast context. A burst that
ends early with no fault, followed by another ONU's burst, is normal. A burst
of length zero follows the same rules, so it can be good, and every fragment
sent into it is a burst error.

On the ONU's transmit direction the bursts are the ONU's own grants, which
the framer marks with owner 0. A fragment outside a good burst window, in a
truncated burst or in a burst of another owner is a burst error and is
dropped, never sent in clear. Several bursts may lie in one frame, and a burst
after an idle gap starts at full rate: its first beat leaves 48 cycles after
it entered when the sink is ready.

Fragment checks
---------------

The engine checks each fragment in this order, and the first failing check
names its class. The class decides the outcome.

==  ==========  ===========================================================================
#   class       condition
==  ==========  ===========================================================================
1   header      hdr_err is set
2   descriptor  length is 0; offset is not a multiple of 8; offset is below the end of the
                previous fragment of the frame, rounded up to 8; offset + length exceeds the
                frame length
3   frame       as under frames and bursts
4   burst       US: no good burst, or outside its window
5   port ID     the port ID is not in the classifier
6   burst       US: ONU differs from the burst owner, or a broadcast port ID
7   key         see keys; also a key needed while the port's keys are being zeroized
8   reuse       the counter blocks are not above the slot's high-water mark
==  ==========  ===========================================================================

The end of the previous fragment is updated by every fragment that passes
checks 1 and 2, and is reset by a frame mark. The engine then checks the
length against the beats. For a fragment with no header or descriptor error
and beats of ``b`` bytes, the last beat must be beat ``ceil(length / b) - 1``
with TLAST and the matching TKEEP, and every earlier beat must have TKEEP all
ones and no TLAST.
A fragment with a header or descriptor error is taken as received, up to its
TLAST. Such a fragment may carry at most 524,280 bytes (the longest frame),
and the byte counters count its bytes exactly up to that bound.

* TLAST early: that beat is the fragment's last output beat, with TLAST and
  class length.
* A partial TKEEP before the last beat: that beat is the fragment's last
  output beat, with TLAST and class length, and the input beats after it up
  to TLAST are dropped.
* TLAST missing on the last beat: that beat leaves with TLAST and class
  length, and the input beats after it up to TLAST are dropped.
* TLAST on time with the wrong TKEEP: the beat leaves with class length.

The intake drops the beats after a length fault before the fragment's
decision is known, so their bytes are counted under class length whatever
the fragment's own class, and no fragment is counted under length for them.

Outcomes
--------

Every fragment has exactly one outcome (passed, dropped, cut or flagged)
under one class.

==============  ======================================  ==============================================
class           transmit                                receive
==============  ======================================  ==============================================
none            passed, encrypted or clear              passed, decrypted or clear
header to       dropped                                 flagged and passed unchanged, or dropped, by
reuse (1 to 7)                                          the RX_POLICY bit of the class
length (8)      cut at the faulty beat                  cut at the faulty beat
contract (9)    not used                                dropped or cut, see the rate contract
deadline (10)   cut                                     cut
init (11)       not used                                dropped
==============  ======================================  ==============================================

* A dropped fragment never leaves. All its bytes are counted under its class.
* A flagged fragment leaves unchanged (not decrypted), with err and err_class
  on its last beat.
* A fragment is cut when a fault is found after some of its beats may have
  left. For length faults the faulty beat leaves as the last beat, as above.
  For a missing keystream block, a null beat with TLAST, err and class
  deadline takes the place of the first beat that lacks its block, and the
  fragment's later beats are dropped. When the block of the fragment's first
  beat is already missing, the whole fragment is dropped instead, so that no
  null beat appears at a packet start. Only the bytes not sent are counted as
  dropped.
* A cut keeps the class of a fragment that already has one from its
  decision (for example a flagged receive fragment cut for the contract).
* A beat never leaves in clear when its fragment was to be encrypted or
  decrypted.
* A transmit request is never discarded. A receive block that would come
  after its beat has left is discarded and its beat is cut as above.

Classification
--------------

Each port has a classifier of 4 ways of 256 rows (16 in the ONU build) with
two entries a row, and an 8-entry stash. An entry holds a port ID, an ONU
index (0 to 127, only 0 in the ONU build), a
broadcast bit, an encrypt bit and a valid bit. A lookup matches at most one
entry, because an insert refuses a port ID that is already present.

Way ``w`` hashes a port ID with an H3 function: the row is the XOR, over every
bit ``i`` set in the port ID, of the constant ``Q[w][i]``. The ONU build takes
the low four bits of the same hash.

===  ============================================================================
way  Q[w][0] to Q[w][15], hexadecimal
===  ============================================================================
0    3a c5 71 9e 2d b4 58 e7 16 ab 4f d2 83 6c f9 25
1    d1 4b a6 1f e8 73 9c 35 ca 57 2e b9 64 f3 08 8d
2    6f b2 19 c4 7d 26 e1 5a a3 3e d5 48 97 0b 7c f6
3    94 2f db 63 0e c7 35 a8 51 ec 8a 1d bf 42 e5 79
===  ============================================================================

Insert places the entry in the candidate row with the fewest valid entries
among rows with a free entry, the lowest way on a tie, in the lower free entry
of that row. With no free candidate entry it takes the lowest free stash
entry, and with none it fails (result full). Delete clears an entry and modify
rewrites its ONU, broadcast and encrypt fields in place. Every update is a
single row write, so a lookup sees either the old or the new entry.

A transmit fragment whose entry has encrypt clear passes in clear with
key_index 0. Otherwise transmit uses the context's transmit active slot (the
broadcast context's for a broadcast entry, which exists on DS only). Receive
uses the slot named by key_index, for a clear or an encrypted port ID alike,
except that key_index 0 is clear and allowed only for a port ID whose encrypt
bit is clear. On the ONU's receive direction a broadcast port ID uses the
broadcast context's slot named by key_index.

The ONU's receive direction sees every DS fragment of the PON. A fragment
whose port ID is not in its classifier is a port-ID error, flagged or dropped
by the RX_POLICY bit of that class and counted there, which is the ONU's
normal filtering. Software of an ONU sets the policy bit and the interrupt
enable of that class to suit.

Keys, switching and reuse
-------------------------

Each port holds 258 key slots: slots A and B of each of its 128 ONUs, and two
broadcast slots, which form one more context that behaves like an ONU. The
ONU build holds four: slots A and B of its own context (ONU 0) and the two
broadcast slots. Keys
are write-only. Each slot has a valid bit and a fresh bit, both set by a key
load. Software must load distinct keys into distinct slots, across ports,
because the counter block carries no port or ONU field.

Each context holds, per direction, its active slot, and one switch record:
the target slot, the switch frame ``F``, the end of the receive grace window
``E = F + grace`` modulo 2^48 (grace is the GRACE register at the
announcement, and a switch whose ``F + grace`` passes 2^48 - 1 therefore has
no receive grace window), and one
taken bit per direction. Out of reset and after zeroize, both active slots are
A and there is no switch record.

A direction takes a switch at the first fragment of the context in that
direction whose frame is confirmed, whose count is at least ``F``, and which
passes checks 1 to 6 of the check table (so a key or reuse error still
takes). Taking sets the direction's active slot to
the target and the taken bit. When the transmit direction takes, its old
slot loses its fresh bit. Before a command on a context is judged, the engine also takes the
switch in each direction whose confirmed frame count has reached ``F``, even
without a fragment. Activation stays done when frame counts later go down.

Key selection:

* Transmit uses the transmit active slot. It is a key error when that slot is
  not valid.
* Receive accepts key_index 1 or 2 when the named slot is valid and is either
  the receive active slot or the other slot inside the grace window, that is
  when the receive switch is taken and ``F <= f <= E`` for the fragment's
  frame count ``f``. Key index 3, an invalid slot or any other slot is a key
  error.
* The broadcast context is used on DS only. Its US half of a switch is taken
  when the US confirmed frame count reaches ``F`` before a command is judged,
  which needs US frame marks in every frame, so broadcast keys can be rotated
  again and again.

The reuse guard keeps, per slot and direction, a high-water mark ``(hf, hi)``
of a 48-bit frame count and a 16-bit block index, which a key load clears to
``(0, 0)``. A cleared mark admits every use. A fragment with ``n = ceil(length
/ 16)`` blocks from block index ``i = offset / 8`` in frame ``f`` may use the
slot only if ``(f, i)`` is at or above ``(hf, hi)`` in frame-then-index order.
Otherwise it is a reuse error. A fragment that is encrypted or decrypted
moves the mark to ``(f, i + n)``. A fragment lies inside its frame, so
``i + n`` is at most 65,535 (an 8-byte fragment at offset 524,272) and never
reaches 2^16. Fragments that are cleared, dropped or flagged leave the mark
alone.

Key store protection
--------------------

Every stored key is protected by an error-correcting code. Each 64-bit half of
a key (half 0 is key bits 63:0, half 1 bits 127:64) is one (72,64) extended
Hamming codeword with seven Hamming check bits and an overall parity bit. The
slot's row number enters the Hamming check bits of both halves, through a
different map in each half, but never the overall parity. Unicast slot ``s`` of
ONU ``n`` is row ``2n + s``, and the broadcast slots are rows 256 and 257.

A stored row is 144 bits. Bit positions 0 to 127 are the columns of the key
RAM and positions 128 to 143 the check columns beside it. Even positions
belong to half 0 and odd positions to half 1, so two adjacent cells never
belong to the same half. The broadcast rows are kept in flops with the same
layout. The code guarantees, per half, that one flipped bit is corrected and
two are detected. A read of a row with the check bits of another row is
always uncorrectable.

Reading a key
~~~~~~~~~~~~~

Every read of a row is checked, and has one of three outcomes:

=============  ==============================================================
outcome        condition
=============  ==============================================================
clean          no flipped bit in either half
corrected      one flipped bit in one or both halves, none with two
uncorrectable  two flipped bits in at least one half
=============  ==============================================================

A fragment reads its key row when it has passed the checks before key
selection and names a valid slot that it may use. A fragment whose key read
is clean or corrected is handled as before, with the corrected key. Its output is the same as without the flip. A fragment
whose key read is uncorrectable never uses the key. It is a key error whatever the reuse guard finds, so
transmit drops it and receive flags or drops it by the key class's policy bit, and the slot
is poisoned.

A poisoned slot has its valid and fresh bits cleared, so fragments and
announcements see it as empty (a key error, result empty). A key load or a
zeroize clears the poisoned bit. For the refusals of a key load (in use,
pending, grace) a poisoned slot counts as valid, so a poisoned slot that a
direction uses cannot be reloaded. The recovery is to load the other slot and
announce a switch to it. One exception: a load into a poisoned slot that is
the target of a switch that neither direction has taken is accepted.

Scrubbing and repair
~~~~~~~~~~~~~~~~~~~~

Each port has a scrubber that reads its 258 rows in turn, from row 0 to row
257, and counts a pass when it has read row 257. In the ONU build it reads
rows 0, 1, 256 and 257, and the bounds below hold with 4 in place of 258. A scrub read becomes due
``N`` cycles after the previous one entered the port's merge, where ``N`` is
ECC_CTRL.interval (0 acts as 1), and not before the previous scrub read has
been checked, 7 cycles after it entered. A due scrub read enters at the first merge
cycle that no fragment, mark, command or repair takes and that is not a
bubble behind a key write, so it never delays traffic. The scrubber stops
while ECC_CTRL.enable is clear and resumes at the next row when it is set.

A scrub read of a valid slot has the same outcomes as a fragment read: a
corrected row is counted and repaired, an uncorrectable row poisons the slot.
A scrub read of a slot that is not valid counts nothing and changes nothing.

A repair rewrites one row with its corrected codeword. A corrected read by a
fragment or the scrubber requests the repair of its row. Each port holds one
pending repair, and a request that finds one pending, or a scrub read in
flight, is dropped, because the scrubber finds the row again. While a repair is pending the scrubber issues
no read. A pending repair enters at the first free merge cycle, ahead of a
due scrub read. It reads the row again and writes the corrected codeword when
the read is corrected, writes nothing when it is clean, and poisons the slot
when it is uncorrectable. A repair's own read is counted only when it is
uncorrectable. A key load of a row cancels a repair of that row requested by
a read ordered before the load, so a repair never rewrites a newer key.

Under the rate contract a due scrub read or a pending repair waits at most 80
cycles for its merge cycle, so a pass takes at least ``258 * max(N, 7)``
cycles and at most ``258 * (max(N, 7) + 80)`` cycles when no repair is
requested, and at most ``258 * (max(N, 7) + 160)`` cycles otherwise. Scrub reads and repairs do not change the 48-cycle latency.

During a zeroize sweep, and during the clearing sweep out of reset, the
scrubber and repairs are idle. A zeroize drops the pending repair, and the
scrubber restarts from row 0 when the sweep ends. Every sweep writes the
codeword of the zero key into each row, so every row holds a clean codeword
when the sweep ends.

Counting and reporting
~~~~~~~~~~~~~~~~~~~~~~

A port's corrected count adds one for each fragment or scrub read of a valid
slot that is corrected. Its uncorrectable count adds one for each poisoning.
Both saturate at 2^32 - 1. Each counted event sets ECC_LAST of its port and
the sticky interrupt bit of its kind. The fragments themselves are counted
in class key as before. The SCRUB_PASSES count of a port adds one per pass
and wraps.

The number of corrected events depends on when repairs find a free merge
cycle, and the order is free. A test may rely on these bounds. Let ``k``
rows of valid slots of one port hold a correctable error at time ``t0``, with
no new flip after ``t0``. Once SCRUB_PASSES has moved on by two from its
value at ``t0``, none of these rows holds an error, and the corrected count
has grown by at least ``k`` and at most ``k`` plus the number of fragments
that read these rows in between. The bounds hold when all flips of one row
are placed in one cycle, or when SCRUB_PASSES moves on by two between them. A
row with two flips in one half is poisoned by the first read of its valid
slot, and counted once. The uncorrectable count is defined once
SCRUB_PASSES has moved on by two after the row was written, because a load or
zeroize that rewrites such a row before any read leaves it uncounted.

Whether a command that names a slot with an uncorrectable row is judged
before or after the scrubber poisons the slot is also free: an announcement
onto it gives ok or empty, and a load into the target of an untaken switch
gives pending or ok. Once SCRUB_PASSES has moved on by two after the row was
written, the slot is poisoned.

Error injection
~~~~~~~~~~~~~~~

ECC_INJECT arms one port to flip one or two stored bit positions of the row
written by that port's next accepted key load. The written row is the
codeword XOR a mask with a one at each enabled position, so two enabled
positions that are equal flip one bit, and a position above 143 flips
nothing. The port disarms itself when such a load writes its row, and at
the CMD write of an accepted zeroize of that port. A load that is refused
leaves it armed. A
write to ECC_INJECT replaces the setting. A write while a key load of the
armed port is busy gives that load either setting.

Key derivation and message integrity
------------------------------------

The engine holds one 128-bit session key per unicast ONU context and derives
the data keys of that context from it, so no data key crosses the bus. It
also computes and checks the integrity code (MIC) of management messages
under an integrity key that it derives from the same session key. An OLT
build and an ONU build that hold the same session key and are given the
same context derive the same keys. These functions sit in one management
crypto unit with its own iterative AES-128 core, and are reached only
through the commands and registers below. The fragment path is not changed
by them.

Every key and MIC here is AES-CMAC as NIST SP 800-38B and RFC 4493 define it.
Blocks are 16 bytes with byte 0 as the most significant byte, as for the
counter block.

Session keys
~~~~~~~~~~~~

Session key rows are numbered ``port * ONUs + ONU`` (1,024 rows in the
default build, 256 in the layout build, 128 in the smoke build, 512 in the
25G build and 1 in the ONU build). The broadcast context has no session key.
Each row has a valid bit and a poisoned bit, both clear after reset.

A session-key load (opcode 8) writes KEY0 to KEY3 into the row of the
context named by MC_TARGET, sets its valid bit and clears its poisoned bit.
A zeroize of a port clears the valid and poisoned bits of every row of that
port, and overwrites the rows themselves before the command ends.

A row is stored with the key store's code: two (72,64) extended Hamming
codewords in the stored layout of a key row, 144 positions, even positions in
half 0 and odd positions in half 1. The row number is 10 bits wide here and
enters the Hamming check bits through the maps in the table below. A read of
a row with the check bits of another row is always uncorrectable.

=====  ==================================================
half   row bits of Hamming check bits 0 to 6
=====  ==================================================
0      {0, 7}, {1, 7}, {2, 8}, {3, 8}, {4}, {5}, {6, 9}
1      {1, 8, 9}, {1, 7}, {0, 6}, {0, 5}, {4}, {3}, {2}
=====  ==================================================

Every command that uses a session key reads its row first:

* a row that is not valid gives result no session key, and nothing is read;
* a poisoned row gives result session key uncorrectable, and nothing is read;
* a clean or corrected read is used, a corrected read is counted and its row
  is written back with the corrected codeword;
* an uncorrectable read poisons the row, is counted, and gives result
  session key uncorrectable.

So once a row has two flipped bits in one half, every later command on it
ends with session key uncorrectable until a session-key load or a zeroize,
whether the scrub or a command read it first.

Scrub of the session-key store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A background scrub visits the rows from 0 up, one row every ``max(N, 4)``
cycles, where ``N`` is ECC_CTRL.interval (0 acts as 1), and counts a pass
in SK_SCRUB_PASSES after it has visited the last row. It visits only while
no command of opcodes 8 to 11 or zeroize is in the unit and ECC_CTRL.enable
is set, and it holds its place otherwise. A visit to a row that is not valid,
or poisoned, reads and counts nothing. A zeroize does not move the scrub,
which goes on from its row. A visit to a valid row is a scrub step of at most
4 cycles: it reads the row, checks it, and writes the corrected codeword
back when the read is corrected, or poisons the row when it is
uncorrectable. A poisoned row is not read again.

A scrub step is atomic with respect to commands. A CMD write that arrives
during a step is accepted as usual and the command starts when the step has
ended, at most 4 cycles later, so a write-back always lands before the
command reads or writes the row. With no command and no change of
ECC_CTRL.interval in between, a pass takes
exactly ``R * max(N, 4)`` cycles for ``R`` rows, and a test may rely on each
row having been visited within two passes.

Counting:

* SK_CORR adds one for each corrected read of a valid row, by a command or
  the scrub. A row with one flipped bit per half is repaired by the first
  read and counted once.
* SK_UNCORR adds one for each poisoning, so once per row and load.
* SK_LAST of a poisoning names every half that had an error, the corrected
  one included.
* Both saturate at 2^32 - 1. Each counted event sets SK_LAST and
  IRQ_STATUS[14] (corrected) or [15] (poisoned), as key store events do.
  Which of a command and the scrub reads a flipped row first is free, and so
  is the source that SK_LAST shows for it.

ECC_INJECT with [28] set arms the next session-key load of the port it
names instead of that port's next key load. The written row is the codeword
XOR the positions enabled, as for a key load. The load disarms it, and so
does the CMD write of an accepted zeroize of that port. A session-key load
that is refused leaves it
armed.

Derivation
~~~~~~~~~~

A key derive (opcode 9) computes the data key

    ``Kd = CMAC(SK, LABEL_DATA || C)``

where ``SK`` is the session key of the context named by MC_TARGET,
``LABEL_DATA`` is the byte 0x01 and ``C`` the 15 bytes of MC_CTX0 to MC_CTX3,
byte 0 of the block being the label. It then performs exactly a key load of
``Kd`` into the slot named by MC_TARGET: the key load's refusals (zeroizing,
in use, pending, grace) and results, and its effects (valid and fresh set,
high-water marks cleared, an armed key store injection used). The derived key
never reaches a register that the bus can read, and KEY0 to KEY3 are left as
they are. The engine gives the context no meaning, and the block holds no port
or ONU index, so the two ends of a link may number their contexts
differently.

Message integrity
~~~~~~~~~~~~~~~~~

The integrity key of a context is ``Ki = CMAC(SK, LABEL_MIC || 0^15)``, with
``LABEL_MIC`` the byte 0x02. It is derived again by each message command and
never stored. The MIC of a message ``M`` of ``n`` bytes (0 to 2,048) in line
direction ``d`` is the most significant 4 or 8 bytes of

    ``CMAC(Ki, H || M)``

where the header block ``H`` has byte 0 equal to ``d`` (0 DS, 1 US), bytes 1
and 2 equal to ``n`` (byte 1 most significant) and bytes 3 to 15 zero. ``H || M``
is at least one block, so a message of 0 bytes is the complete block ``H``.

The message sits in the message buffer, byte ``i`` at buffer byte ``i``. The
buffer holds 2,048 bytes as 512 words at offsets 0x800 to 0xFFF, byte ``4w``
in [31:24] of word ``w`` as for the key registers. Bytes past ``n`` are not
read.

* MIC generate (opcode 10) writes the MIC to MIC0 (bytes 0 to 3, byte 0 in
  [31:24]) and MIC1 (bytes 4 to 7), and MIC1 is written zero for a 4-byte
  MIC. It ends with ok.
* MIC check (opcode 11) compares the MIC with MIC0, and MIC1 too for an
  8-byte MIC, as they were at the CMD write. It ends with ok on a match, and
  otherwise with MIC mismatch, which also adds one to MIC_FAILS (saturating
  at 2^32 - 1) and sets IRQ_STATUS[16], both in the cycle after CMD_STATUS
  shows done. MIC0 and MIC1 are not changed.

Access rules
~~~~~~~~~~~~

A secure privileged access has PPROT[0] set and PPROT[1] clear. Only such an
access may:

* read or write MC_TARGET, MC_MSG, MC_CTX0 to MC_CTX3, MIC0, MIC1 and the
  message buffer;
* write KEY0 to KEY3 and SEED0 to SEED3;
* write CMD with opcode 5 to 11 (key load, announce, zeroize, session-key
  load, derive, MIC generate, MIC check).

Any other such access ends with PSLVERR and has no effect, and a read returns
zero. The CMD writes of opcodes 1 to 4 and every other register keep their
rules.

The arguments of opcodes 8 to 11 are taken from MC_TARGET, MC_MSG, MC_CTX0 to
MC_CTX3 and (for a check) MIC0 and MIC1 at the CMD write, and CMD[10:8] is
ignored for these opcodes. A later write to an argument register does not
change a command that has started.

Each key register has a written bit, set by a write to it and cleared with
the register. A key load (5) or a session-key load (8) whose CMD write finds
any of the four written bits clear ends with bad argument. The key registers
and their written bits clear when a key load or a session-key load ends,
whatever its result, including bad argument.

Opcodes 8 to 11 also end with bad argument, at the CMD write, when MC_TARGET
names a port at or above CONFIG.ports, the broadcast context, or an ONU at or
above the build's ONUs (every ONU other than 0 in the ONU build), and opcodes
10 and 11 when MC_MSG.length is above 2,048.

Commands 8 to 11 are commands like the others: one command at a time in the
whole engine, busy until done, and a CMD write while busy ends with PSLVERR.
The one exception is a secure privileged zeroize CMD write while a MIC
generate or MIC check runs. It is accepted: the message command ends at once
with result aborted (shown in MC_RESULT, and MIC0, MIC1 and MIC_FAILS are not
changed), the core is cleared, and the zeroize runs as usual. CMD_STATUS then
shows the zeroize. A zeroize CMD write accepted in the cycle in which the
MIC command ends inside the unit also gives aborted, so a zeroize accepted
while CMD_STATUS shows a MIC command busy always ends it with aborted. The
aborted command sets no bit of its own in IRQ_STATUS, and the zeroize sets
[13] when it ends. A zeroize CMD write that names an absent port, or that is
not secure privileged, ends with PSLVERR during a MIC command as during any
other. MC_RESULT also records a command of opcodes 8 to 11 that ends with bad
argument or not seeded at its CMD write. The read-only registers from 0x1A0 to 0x1B4 keep
the ordinary access rules.

While a message command runs, and while the buffer is cleared out of reset,
every access to the buffer ends with PSLVERR and has no effect. A write to
MIC0 or MIC1 while a message command runs also ends with PSLVERR.

Timing
~~~~~~

Times are from the CMD write's access phase to the cycle in which CMD_STATUS
shows done, with no scrub step at the CMD write (add at most 4 cycles for
one).

=====================  ====================================================
command                ends within
=====================  ====================================================
session-key load       16 cycles
key derive             60 cycles more than a key load of the same slot
MIC, ``n`` bytes       ``120 + 24 * ceil(n / 16)`` cycles: 192 for 48 bytes,
                       3,192 for 2,048 bytes
zeroize                when the port's key sweep has ended and its session
                       rows have been overwritten, at most the sweep length
                       plus 8 cycles after the CMD write (264 cycles, 10 in
                       the ONU build)
=====================  ====================================================

These hold with the fragment path idle or at full load, because the unit
shares nothing with it except the key load of a derive.

Self-test
~~~~~~~~~

Out of reset the unit runs the two AES-CMAC examples of RFC 4493 with a
16-byte and a 40-byte message (Examples 2 and 3) through its core, so that
both subkeys are checked, and clears the message buffer to zero in 256
cycles. Both run beside the pipelines' test and the clearing sweep. STATUS.ready
stays low until they have finished, and a failure keeps the engine in the
failed state of a pipeline failure (STATUS[2] and IRQ_STATUS[12]).

The core's state, key, subkey and chaining registers are cleared at the end of
every command, by an abort and by reset.

Masking
-------

In a build with ``masked`` set, every AES computation of the pipelines and of
the management core runs on four shares of the state and of the round key,
and every S-box is computed on shares. The masks come from a pseudo-random
generator inside the engine, seeded by software through SEED0 to SEED3.
Masking is against first-order power and field measurement. It is not seen
at any port: every output beat, counter, result and timing is the same as in
the unmasked build of the same size.

Not masked: the key store and its check bits, the path that carries a key
from the key store to a pipeline input, KEY0 to KEY3, the session-key store,
the CMAC subkey and chaining registers, the MIC registers and the combine
units. A key or a keystream block is held in clear there.

Seeding
~~~~~~~

Out of reset the generator runs from a fixed start state, so its masks are
known until software seeds it. Software writes the 128-bit seed to SEED0 to
SEED3 (seed byte ``4n`` in SEEDn[31:24]) with secure privileged writes.
Each SEED register has a written bit, set by a write to it. A SEED3 write
takes the seed when the written bits of SEED0, SEED1 and SEED2 are all set.
The four words and their written bits then clear. A SEED3 write that finds
any of those bits clear ends with PSLVERR, and nothing changes: the words
and written bits keep their values.

A taken seed starts a second set of generator state, which warms up while
the running set keeps giving masks, and replaces it when the warm-up ends.
STATUS[5] (seeded) is set when the first set warmed up from a seed taken
since reset replaces the running one, at most 24 cycles after the access
phase of the taking write. A reseed may follow at any time, under traffic,
and changes no output. A seed taken while an earlier one warms up replaces
it and starts the warm-up again. Reset clears STATUS[5], the SEED words and
their written bits, and restarts the generator from its fixed state.

While STATUS[5] is clear in a masked build, a key load (5), a session-key
load (8) or a derive (9) ends with result not seeded (19) and has no effect,
so no secret key reaches a pipeline or the core under known masks. This is
judged at the CMD write before every other result of these commands. The
key registers and their written bits clear as for any other end of a key
load or session-key load, and MC_RESULT records a session-key load or derive
refused this way. Every other command is judged as in an unmasked build.
Because reset clears every data key and session key, no fragment is
encrypted and no MIC is computed with a secret key before seeding. The
self-tests run on their public vectors before seeding.

A read of SEED0 to SEED3 returns zero. A write that is not secure privileged
ends with PSLVERR and has no effect. In an unmasked build the four SEED
addresses are unmapped (every access ends with PSLVERR), STATUS[5] and
CONFIG[15] read zero, and no command ends with not seeded.

Counter blocks and keystream
----------------------------

=======  =============================================
bits     field
=======  =============================================
127      line direction, 0 for DS, 1 for US, in both roles
126:72   zero
71:24    frame count
23:0     block index
=======  =============================================

Block ``k`` of a fragment at offset ``o`` has index ``o / 8 + k`` and covers
payload bytes ``16k`` to ``16k + 15``. Its keystream is AES-128 of the counter
block under the slot's key, with byte 0 in bits 127:120. Keystream byte ``j``
is XORed onto payload byte ``16k + j``. With 8-byte beats, beat ``2k`` uses
keystream bytes 0 to 7 on lanes 0 to 7 and beat ``2k + 1`` bytes 8 to 15. With
16-byte beats, beat ``k`` uses the whole block, byte ``j`` on lane ``j``. A
payload therefore gives the same ciphertext in every build for the same key,
frame, offset and direction.

Latency
-------

A beat accepted at cycle ``t`` (TVALID and, on transmit, TREADY) is presented at
the output in cycle ``t + 48``. A null terminator leaves in the cycle of the
beat it replaces.

On transmit the output path is the port's delay line followed by two registers, a
read stage and the output register. Every accepted beat and mark takes one
entry of the delay line, except beats that the intake drops (after a length
fault or for the contract), and each entry is due in cycle ``t + 46``. In each
cycle, in this order:

* the beat in the output register leaves if the output's TREADY is high;
* the entry in the read stage moves into the output register if it is a beat
  to be sent and the output register is empty or its beat is leaving, and
  an entry of a dropped fragment is removed from the read stage at once;
* the oldest entry of the delay line moves into the read stage if it is due
  and the read stage is empty or its entry is moving on.

Without backpressure this gives exactly ``t + 48``. After the sink has held
TREADY low, the output runs behind until a gap in the input lets it catch up.
We depart here from the plan, which had entries wait only while TREADY is
low, because the delay line has one read port and takes one entry a cycle,
and an entry of a dropped fragment still takes its turn.

Registers
---------

APB4 with 12-bit byte addresses, 32-bit data and no wait states (PREADY is
high except in reset). Accesses are to whole words. An access to an unmapped
address, a write to a read-only register, a write with PSTRB other than
``1111``, and a CMD write while a command is busy end with PSLVERR and have no
effect. Reads of write-only registers return zero. Bits that a register's row
does not name read 0 and ignore writes. The C header
``include/lve_regs.h`` gives the same map.

======  ===============  ====  =======================================================================
offset  name             type  fields
======  ===============  ====  =======================================================================
0x000   ID               RO    0x4C564530
0x004   VERSION          RO    0x00010601
0x008   CONFIG           RO    [3:0] ports, [7:4] pipelines, [8] role (0 OLT, 1 ONU), [14:10] beat
                               width in bytes (8 or 16), [15] masked
0x00C   STATUS           RO    [0] ready, [1] self-test done, [2] self-test failed, [3] command busy,
                               [4] a zeroize sweep is running, [5] seeded (masked builds)
0x010   FRAME_LEN_DS     RW    [18:3] DS frame length in bytes, a multiple of 8, reset 524280;
                               [2:0] read 0 and ignore writes
0x014   FRAME_LEN_US     RW    [18:3] US frame length in bytes, a multiple of 8, reset 524280;
                               [2:0] read 0 and ignore writes
0x018   GRACE            RW    [7:0] receive grace window in frames, reset 1
0x01C   RX_POLICY        RW    [7:1] receive, per class 1 to 7: 1 drops, 0 flags and passes; other
                               bits read 0; reset 0
0x020   IRQ_STATUS       W1C   [11:1] a fragment was counted in class 1 to 11, [12] self-test failed,
                               [13] command done, [14] a key or session-key read was corrected,
                               [15] a key slot or session-key row was poisoned, [16] MIC mismatch
0x024   IRQ_ENABLE       RW    [16:1], irq_o is high while a bit is set in IRQ_STATUS and IRQ_ENABLE
0x030   CMD              WO    [3:0] opcode, [10:8] port (ignored for opcodes 8 to 11); the write
                               starts the command; opcodes 5 to 11 secure privileged only
0x034   CMD_STATUS       RO    [0] busy, [1] done, [12:8] result
0x038   CMD_PORT_ID      RW    [15:0]
0x03C   CMD_ENTRY        RW    [6:0] ONU, [8] broadcast, [9] encrypt, [12] slot (0 A, 1 B)
0x040   CMD_FRAME_LO     RW    switch frame [31:0]
0x044   CMD_FRAME_HI     RW    switch frame [47:32] in [15:0]
0x048   CMD_READ         RO    classifier read: [6:0] ONU, [8] broadcast, [9] encrypt, [10] valid,
                               [17:16] way (0 in the stash), [18] in stash, [31:24] row or stash entry
0x050   KEY0 to KEY3     WO    key bytes 4n to 4n+3, byte 4n in [31:24]; privileged secure access only
0x060   SNAP             WO    any write copies the cycle counter and pipeline counters at once
0x064   SNAP_CYCLES_LO   RO    cycles since reset [31:0]
0x068   SNAP_CYCLES_HI   RO    [15:0] cycles [47:32]
0x070   PIPE_LO(i)       RO    at 0x070 + 8i, i from 0 to 4: blocks issued to pipeline i [31:0];
                               blocks of a cut fragment after the cut may or may not be issued
                               and counted
0x074   PIPE_HI(i)       RO    at 0x074 + 8i: [15:0] blocks [47:32]
0x0A0   CNT_SEL          RW    [3:0] class, [7:4] port-direction (2 x port + dir); a write copies
                               both counters at once
0x0A4   CNT_FRAGS_LO     RO    fragments [31:0]
0x0A8   CNT_FRAGS_HI     RO    [15:0] fragments [47:32]
0x0AC   CNT_BYTES_LO     RO    bytes [31:0]
0x0B0   CNT_BYTES_HI     RO    [15:0] bytes [47:32]
0x0C0   ECC_CTRL         RW    [0] scrub enable, reset 1; [31:16] scrub interval in cycles, reset 1024;
                               a new interval applies from the next scrub read or visit on, and a
                               spacing that has already started keeps the old interval
0x0C4   ECC_INJECT       RW    [7:0] position A, [15:8] position B, [16] flip A, [17] flip B,
                               [26:24] port, [28] session-key store, [31] armed, reset 0
0x100   ECC_CORR(p)      RO    at 0x100 + 16p: corrected count of port p, saturating, reset 0
0x104   ECC_UNCORR(p)    RO    at 0x104 + 16p: uncorrectable count of port p, saturating, reset 0
0x108   ECC_LAST(p)      RO    at 0x108 + 16p: last counted event: [8:0] row, [9] half 0 had an error,
                               [10] half 1 had an error, [12] uncorrectable, [14:13] source (0
                               fragment, 1 scrub, 2 repair), [31] an event has been recorded; reset 0
0x10C   SCRUB_PASSES(p)  RO    at 0x10C + 16p: completed scrub passes of port p, wrapping, reset 0
0x180   MC_TARGET        RW    [2:0] port, [14:8] ONU, [15] broadcast, [16] slot (0 A, 1 B); secure
                               privileged only, reset 0
0x184   MC_MSG           RW    [11:0] message length in bytes, [16] direction (0 DS, 1 US), [20] MIC
                               length (0 four bytes, 1 eight bytes); secure privileged only, reset 0
0x188   MC_CTX0 to 3     RW    at 0x188 + 4n: derivation block bytes 4n to 4n+3, byte 4n in [31:24];
                               MC_CTX0[31:24] is the label's place, reads 0 and ignores writes;
                               secure privileged only, reset 0
0x198   MIC0             RW    MIC bytes 0 to 3, byte 0 in [31:24]; secure privileged only, reset 0
0x19C   MIC1             RW    MIC bytes 4 to 7, byte 4 in [31:24]; secure privileged only, reset 0
0x1A0   MC_RESULT        RO    [4:0] result of the last command of opcodes 8 to 11 to end, aborted
                               included, [8] such a command has ended since reset; reset 0
0x1A4   MIC_FAILS        RO    MIC mismatches, saturating, reset 0
0x1A8   SK_CORR          RO    corrected session-key reads, saturating, reset 0
0x1AC   SK_UNCORR        RO    session-key rows poisoned, saturating, reset 0
0x1B0   SK_LAST          RO    last counted session-key event: [9:0] row, [10] half 0 had an error,
                               [11] half 1 had an error, [12] uncorrectable, [13] source (0
                               command, 1 scrub), [31] an event has been recorded; reset 0
0x1B4   SK_PASSES        RO    completed scrub passes of the session-key store, wrapping, reset 0
0x1B8   SEED0 to SEED3   WO    at 0x1B8 + 4n: seed bytes 4n to 4n+3, byte 4n in [31:24]; secure
                               privileged only; a SEED3 write takes the seed (masked builds only)
0x800   MSG(w)           RW    at 0x800 + 4w, w from 0 to 511: message buffer bytes 4w to 4w+3, byte
                               4w in [31:24]; secure privileged only; cleared out of reset
======  ===============  ====  =======================================================================

An RX_POLICY write applies to every fragment decided after it. A fragment is
decided within 16 cycles of its first input beat, so one whose first beat
arrives 16 or more cycles after the write's access phase takes the new
setting, and one whose first beat arrived earlier may take either. Software
that needs a clean boundary changes the policy while the receive inputs are
idle.

A KEY write without PPROT[0] set (privileged) and PPROT[1] clear (secure)
ends with PSLVERR. The key registers clear when a key load completes. Pipeline
counters of absent pipelines read zero, and so do the ECC registers of absent
ports. The per-port ECC registers are mapped for ports 0 to 7 (0x100 to
0x17C). The addresses from 0x1C8 to 0x7FC are unmapped. The access rules of
the registers from 0x180 up, of the key registers and of CMD are given under
key derivation and message integrity.

A write to ECC_INJECT replaces all of its fields. A write with [31] set arms
the port it names, and a write with [31] clear disarms. A write that names an
absent port arms nothing, so [31] reads 0 while the other fields read back as
written. The armed port clears [31] as described under error injection. A
write in the cycle in which a load clears [31] is kept, because that load was
judged against the setting before the write.

A counted event of any port sets IRQ_STATUS[14] when it is a corrected read
and [15] when it is a poisoning. A read of ECC_CORR, ECC_UNCORR, ECC_LAST or
SCRUB_PASSES returns the value held in the cycle of its setup phase, so an
event counted in the cycle of the access phase shows at the next read.

Statistics
~~~~~~~~~~

Each port-direction has, per class, a fragment counter and a byte counter of
48 bits. Class none counts fragments passed clean and every payload byte
sent, including those of flagged and cut fragments. Each other class counts
its fragments and the bytes dropped under it. So every input byte is either
sent once or counted once, and the input bytes of a port-direction equal the
sum of its byte counters. IRQ_STATUS bit ``c`` is set when a fragment or a
byte is counted in class ``c``. A CNT_SEL write shows a fragment's counts, and
IRQ_STATUS its class bit, from 8 cycles after its last beat leaves the receive
output or the transmit read stage, and bytes that the intake drops from 8
cycles after their beat is accepted.

Commands
~~~~~~~~

Software writes the argument registers, then CMD, then polls CMD_STATUS until
busy clears. Done stays set until the next CMD write. One command runs at a
time in the whole engine.

======  ==========  ===========================================================
opcode  command     arguments
======  ==========  ===========================================================
1       insert      port ID, ONU, broadcast, encrypt
2       delete      port ID
3       modify      port ID, ONU, broadcast, encrypt
4       read        port ID; the result goes to CMD_READ, and after result
                    missing only CMD_READ[10], which is 0, is defined
5       key load    ONU or broadcast, slot, KEY0 to KEY3
6       announce    ONU or broadcast, target slot, switch frame
7       zeroize     the port; done when its clearing sweep ends and its session
                    rows are overwritten
8       SK load     MC_TARGET port and ONU, KEY0 to KEY3
9       derive      MC_TARGET port, ONU and slot, MC_CTX0 to MC_CTX3
10      MIC gen     MC_TARGET port and ONU, MC_MSG, the message buffer
11      MIC check   MC_TARGET port and ONU, MC_MSG, the message buffer, MIC0,
                    MIC1
======  ==========  ===========================================================

A port at or above CONFIG.ports or an unknown opcode gives result bad argument, and
so does, in the ONU build, a command that names a unicast ONU other than 0.
The broadcast context keeps its own address, the broadcast bit.

======  =============  =================================================================
result  name           meaning
======  =============  =================================================================
0       ok
1       full           insert found no free entry
2       duplicate      insert of a port ID already present
3       missing        delete, modify or read of an absent port ID
4       in use         key load into a valid slot that a direction has active
5       pending        key load into the target of a switch not taken in both directions
6       grace          key load into the old slot, valid or not, while the grace window is open
7       zeroizing      key load or announce while the port's keys are being cleared
8       past           F is not above a direction's confirmed frame count
9       active         the target is an active slot
10      empty          the target is not valid
11      stale          the target is not fresh
12      half           the previous switch is taken in one direction only
13      grace          the previous switch's grace window is open
14      bad argument
15      no session     the context has no valid session key
16      SK uncorr      the context's session-key row is poisoned
17      MIC mismatch   MIC check found another MIC
18      aborted        a message command ended by a zeroize (MC_RESULT only)
19      not seeded     key load, session-key load or derive before the generator is seeded
======  =============  =================================================================

A key load is judged in the order not seeded, bad argument, zeroizing, in use,
pending, grace (bad argument for unwritten key registers or an absent port is
given at the CMD write). An
announcement is judged in the order zeroizing, past, half, grace, active,
empty, stale. Both first take due switches as described under keys. The
grace window counts as open when the receive switch is taken and
``F <= fu <= E`` for the receive confirmed frame count ``fu``. A direction with no confirmed frame
since reset sets no bound for past and keeps the window closed. A switch
record that neither direction has taken is replaced by a new announcement. A
key load sets valid and fresh and clears both high-water marks of the slot.

Zeroize clears the valid, fresh and poisoned bits of every key slot of the
port at once, then writes the zero key's codeword into every key row and
clears the context states and the high-water marks in a sweep of 256 cycles
(2 in the ONU build).
Fragments that need a key during the sweep are key errors.

Order where requests meet
-------------------------

* A command and the fragments of its port are ordered by the port's merge. A
  command applies to exactly the fragments that enter the merge after it. A
  fragment whose first beat was accepted more than 16 cycles before the CMD
  write is ordered before the command. A fragment whose first beat is
  accepted after CMD_STATUS shows the command done is ordered after it. For
  fragments in between, the order is free.
* Frame marks, fragments and commands of one port are seen in one order. A
  command compares against the confirmed frame counts of the marks and
  fragments ordered before it.
* DS and US of one port share the merge, which ranks receive first unless
  the transmit op has waited more than 5 cycles, but no outcome depends on
  their relative order.
* Two commands never meet, because the next command is refused while one is
  busy.
* A classifier lookup and an update of the same row: the lookup sees the old
  entry or the new one, never neither.
* A key load and a fragment on the same slot: the load is refused while the
  slot is active, pending or in its grace window, so no fragment sees its key
  change.
* A counter update and a snapshot in the same cycle: the snapshot holds the
  value before the update.
* A repair and a key load of the same row: a load ordered after the read that
  requested the repair cancels the repair, and a load ordered after the
  repair itself is written after it, so the loaded key always stays.
* A scrub pass and a zeroize: the sweep stops the scrubber and drops the
  pending repair, and the scrubber starts again from row 0 after the sweep.
* Error injection and a zeroize of the armed port: the zeroize disarms it at
  its CMD write, so no later load is flipped unless ECC_INJECT is written
  again after that write.
* Corrected counts and the poisoning of a slot that a command names follow
  the free orders under key store protection.
* An interrupt status bit set and cleared in the same cycle stays set.
* A CMD write during a scrub step of the session-key store: the command is
  accepted and starts when the step ends, at most 4 cycles later, after the
  step's write-back.
* A zeroize CMD write during a MIC command: the MIC command ends with
  aborted and the zeroize runs. A zeroize written during any other command
  ends with PSLVERR.
* A buffer access or a MIC0 or MIC1 write during a message command ends with
  PSLVERR and has no effect.
* A non-secure or unprivileged write of an argument register ends with
  PSLVERR and leaves it as it was, so a secure CMD write after it uses the
  arguments that secure software wrote.
* A double flip in a session-key row found first by the scrub or first by a
  command gives the same result to every command after it (session key
  uncorrectable) and one count in SK_UNCORR. Which one found it shows only
  in SK_LAST.
* A reset in mid-command ends the command with no result, clears every
  session-key valid bit, and leaves no half-written key usable.

Reset and initialization
------------------------

There is one clock domain, so a reset always resets the whole engine. While
rst_ni is low, and for the two cycles its release takes through the reset
synchronizer, every input TREADY is low, receive input beats are ignored, every output
TVALID is low and PREADY is low. Fragments in flight are lost and not counted.
Counters, registers and interrupt state return to their reset values. In a
masked build STATUS.seeded clears, the generator restarts from its fixed
state, and each pipeline and the core take a zero key and block in every
cycle without a valid input, so a key held in the key path is never split
under the known masks.

After reset the engine runs, together:

* a known-answer test that encrypts the FIPS-197 Appendix C.1 block through
  every pipeline and compares the result;
* the two AES-CMAC examples through the management unit's core, and the
  clearing of its message buffer over 256 cycles;
* a clearing sweep of every RAM that holds state: classifier rows and stash,
  context states, keys and high-water marks, over 256 cycles (16 in the ONU
  build). Each key row
  is written with the zero key's codeword, and the scrubbers start when the
  sweep ends. The ECC registers take their reset values.

Until both have finished and the test has passed, STATUS.ready is low,
the transmit input's TREADY stays low, a CMD write ends with PSLVERR, and
receive packets are dropped and counted under class init. Register reads and writes other than
CMD work. A failed self-test keeps the engine in this state and sets
IRQ_STATUS[12].
