Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults that they could show. A second reading of the plan added
rows S1 to S4. Every row below is fixed in the specification
(doc/interface.rst) and the design, and names the test or run that covers it.
The covering tests are make targets, or a case inside one.

.. list-table::
   :header-rows: 1
   :widths: 5 32 9 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A DS fragment of 1,024 bytes gets TLAST early on beat 99 after beats 0
       to 51 have left. Dropping the fragment leaves the output packet without
       TLAST, or counts sent bytes as dropped.
     - data corruption
     - Errors known at the decision drop the fragment. Later errors cut it:
       the faulty beat, or a null beat, carries TLAST and the error, later
       beats are dropped, and only unsent bytes count as dropped.
     - ``test-top-errors`` (TLAST early and late on 1,024-byte fragments,
       both directions); ``test-intake`` length cases
   * - R2
     - One frame mark carries 2^47. A monotone high point jumps there and
       the port stays stuck.
     - hang
     - A frame count is trusted only when the next mark follows it. Fragments
       of an unconfirmed frame are frame errors and touch no switch or reuse
       state. Activation is a latched per-direction event.
     - ``test-intake`` confirmation cases; ``test-top-errors`` corrupted
       mark, restart and skip; ``make recovery``
   * - R3
     - A repeated announcement implies "the other slot", which holds the
       retired key, and also cuts the first switch's grace window short.
     - security
     - An announcement names its target. Slots carry a fresh bit. Switches
       onto a stale slot, while half taken, or during grace are refused.
     - ``test-port_ctrl`` refusal cases; ``test-top-errors`` refused
       announcements; ``make model`` (protocol model)
   * - R4
     - Under DS backpressure, one-beat clear fragments fill the 64-entry
       FIFO but only 32 records exist, so a record is overwritten.
     - data corruption
     - 64 DS records taken as a credit at acceptance.
     - ``test-top-hold_short``; ``test-top-backpressure``
   * - R5
     - After reset, a stale classifier entry survives, a re-insert lands in
       another way, and two entries match. From random power-up state a
       context shows a pending switch at a huge frame.
     - security, hang
     - The clearing sweep runs over every state RAM out of reset, and ports
       and commands wait for it. Insert refuses a port ID already present.
     - ``test-top-reset`` (reset in mid-traffic, re-provision, random start
       state); ``test-classifier`` duplicate insert
   * - R6
     - An 8-byte fragment at offset 262,136 makes the next index 2^15, which
       wraps to (f, 0) and lets a replay of frame f pass.
     - data corruption
     - The mark is stored as (f + 1, 0) on a carry.
     - ``test-port_ctrl`` index carry case; ``make formal`` (reuse guard)
   * - R7
     - The select stage adds F and the grace length and compares the sum in
       one cycle, about 2.0 ns against 1.876 ns.
     - timing
     - The window end E is computed at the announcement and stored.
     - ``make synth`` (default build, clock met with 65 ps to spare by the
       synthesis estimate, latest path inside the keystream scheduler)
   * - R8
     - The US delay FIFO was sized at 48 entries where the contract needs
       16, crossing the flop limit.
     - area
     - 24 entries in flops. A full FIFO is a contract fault, dropped and
       counted.
     - ``test-top-contract``; ``test-intake`` US contract cases
   * - R9
     - DS credits were checked at acceptance but taken ten cycles later, so
       a stalled sink lets blocks be admitted with no ring slot.
     - data loss
     - Every DS credit is taken when the beat is accepted. DS requests are
       never discarded. A ring slot is freed only after its block arrived.
     - ``test-top-backpressure``; ``test-combine`` late result case
   * - R10
     - An aged command, its RAM-write bubble and a US op delay a DS op by
       three merge cycles while the next DS op arrives.
     - data corruption
     - Op queues of four entries, the DS queue room is a DS credit, and the
       budget counts the merge wait.
     - ``test-top-commands``; ``test-port_ctrl`` full-rate lane case
   * - R11
     - A 16-block DS ring cannot cover 64 beats of encrypted traffic at one
       beat a cycle.
     - throughput
     - 32 DS ring slots.
     - ``test-top-throughput``
   * - S1
     - Broadcast slot A is switched in DS. US never carries broadcast
       traffic, so US never takes the switch, and every later announcement
       is refused as half taken. An ONU that goes dark after a DS switch is
       stuck the same way.
     - hang
     - Before a command is judged, each direction whose confirmed frame
       count has reached F takes the switch. The grace window starts at F.
     - ``test-port_ctrl`` lazy take case; ``make model`` (protocol model,
       liveness variant)
   * - S2
     - Mark 101 is lost. Frame 101's fragments are encrypted with count 100
       and pass as good, and frame 102 is unconfirmed and dropped.
     - data corruption
     - The descriptor carries the low four bits of the frame count. A
       fragment that disagrees with the current mark is a frame error, and
       an agreeing fragment confirms a mark that skipped one count.
     - ``test-intake`` lost mark case; ``test-top-lost_mark``
   * - S3
     - After a switch at frame 10^9 with grace 8, the framer restarts at 0.
       The stored window end compares as open for a billion frames and blocks
       the new key.
     - hang
     - The window is open only for F <= count <= E, both bounds stored, so a
       restart below F closes it.
     - ``test-port_ctrl`` restart after switch case
   * - S4
     - Block 1 of a US fragment is missing when its beat leaves. The beat
       before it has already left without TLAST, so the packet has no end.
     - data corruption
     - A null beat with TLAST and the error replaces the first beat that
       lacks its block. A miss on the first beat drops the whole fragment, so
       a null beat is a mark only at a packet start.
     - ``test-combine`` missing block case; ``make formal`` (combine)
