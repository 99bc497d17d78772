Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults that they could show. A second reading of the plan added
rows S1 to S4, the review of the key store protection plan rows K1 to
K9, the review of the ONU build plan rows O1 to O8, and the review of the
25G build plan rows G1 to G4, the review of the key derivation and
message integrity plan rows C1 to C9, and the review of the masked S-box
plan rows M1 to M6. A code review of the masked units added row M7, and a review of the
RTL of release 1.6 rows E1 to E5. Every row below is fixed in the specification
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
     - The mark was stored as (f + 1, 0) on a carry. With frames of up to
       524,280 bytes the index is 16 bits and can no longer carry (row G4).
     - ``test-port_ctrl`` end-of-frame case; ``test-top-max_frame`` (replay
       refused); ``make formal`` (reuse guard)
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
   * - K1
     - An uncorrectable read poisons the active slot of an ONU and clears
       valid, so the in-use refusal no longer holds. A reload of the same
       key repeats counter blocks after a framer restart, and a new key
       decrypts the ONU's US traffic wrongly.
     - security
     - A poisoned bit per slot, set with the clearing of valid and fresh and
       cleared by a load or a zeroize. The in-use, pending and grace
       refusals count a poisoned slot as valid.
     - ``test-top-ecc_poison`` (load into a poisoned active unicast and
       broadcast slot refused, recovery by a switch)
   * - K2
     - A scrub read poisons the target of an announced switch. Loads of
       either slot and announcements of either are refused, and at F both
       directions take the switch onto an empty slot.
     - hang
     - A load into a poisoned target of a switch that neither direction has
       taken is accepted.
     - ``test-top-ecc_poison`` (target poisoned before F, refused as empty by
       an announcement, reloaded, traffic under the new key after F)
   * - K3
     - A repair that writes in the cycle after its read cannot decode in
       time, and one that writes later meets the next fragment's read, so
       the write is lost or another slot is poisoned.
     - timing, data corruption
     - The repair writes from the check stage's register, and the merge
       leaves two empty slots behind a repair.
     - ``test-top-ecc_repair`` (loads before, between and after the scrub
       read of their row and its repair); ``test-top-ecc_flips`` (repairs
       among fragments of other slots, no false poisoning); the key store's
       assertion that no key RAM read meets a write, in every run;
       ``test-port_ctrl`` repair cases
   * - K4
     - A scrub read takes the idle cycle behind a key load. Either another
       slot is poisoned, or the load is lost and the slot encrypts under
       the zero key.
     - security
     - A bubble behind a key write is not a free merge cycle, and no key RAM
       read enters in it.
     - ``test-top-ecc_idle_load`` (loads into idle lanes at interval 1 and
       0, every key used after its switch)
   * - K5
     - Repairs that age like commands hold a DS op at the head of its queue,
       and its decision comes after the landed worst case.
     - timing
     - Repairs never age and take only free merge cycles. The latency table,
       merge wait, op-queue depths and block-0 slack are recomputed with the
       check stage.
     - ``make load`` and ``test-top-latency``, both with the scrubber at
       interval 1 and repairs forced by single flips;
       ``test-top-ecc_scrub_rate``
   * - K6
     - Three flips in one half can decode as a single flip elsewhere, and
       the repair makes the wrong word permanent.
     - minor
     - The halves are interleaved across the columns, and the guarantee is
       one corrected and two detected flips per half.
     - ``make formal`` (job ecc)
   * - K7
     - The same row map in both halves lets some wrong-row reads check clean
       or be miscorrected.
     - minor
     - The row enters the Hamming bits only, through a different map in
       each half, so every wrong-row read is uncorrectable.
     - ``make formal`` (job ecc)
   * - K8
     - A 144-bit row fits no listed macro and needs eight more macros in the
       default build.
     - area
     - The 16 check bits of a row are held in a 256 x 16 flop array beside
       the 256 x 128 key macro.
     - ``make synth`` and ``make pnr``, macro counts unchanged
   * - K9
     - Corrected counts and the result of a command on a slot with two flips
       depend on when repairs and the scrubber find free cycles, so a
       transaction-level model cannot predict them.
     - test design
     - The specification states these orders as free with bounds, and the
       tests place double flips only where the scrub position cannot change
       a command's result.
     - ``test-top-ecc_flips`` (counts against the model's bounds at settle
       points); the final checks of every top-level test (no ambiguous
       command)
   * - O1
     - In the ONU build the builder alternates burst marks and one-beat
       fragments on US at one packet every two cycles. With US ranked first
       in the merge, the DS receive lane gets no slot, its op queue fills
       after two line-paced fragments, and the next DS fragment is lost as a
       contract error. Burst marks also took no op-queue credit.
     - data loss
     - The merge and the keystream scheduler rank receive first in both
       roles, and every packet start on the transmit lane takes an op-queue
       credit, marks included. The merge wait, op-queue depths and block-0
       slack were recomputed for the ONU build.
     - ``make load-onu`` and ``test-onu-load`` (stretches of alternating burst
       marks and one-beat fragments, no receive contract error, no deadline
       miss); ``test-port_ctrl`` (receive-first merge with the transmit lane
       offering an op every cycle); ``test-intake`` (marks every two cycles
       with no lost op)
   * - O2
     - In the ONU build an encrypted DS fragment correctly leaves decrypted,
       so a check bound to DS fires on correct RTL, while nothing checks the
       ONU's US output, the one that must never carry clear text.
     - security
     - The rule reads "never leaves a transmit output in clear or under a
       retired key". The scoreboard check and the fail-closed proof apply to
       the transmit direction of every build.
     - ``make formal`` (job ``combine_onu``); the scoreboard's rule 2 on the
       transmit output in every test of ``test-top-onu``
   * - O3
     - The rule "a command naming an ONU other than 0 is a bad argument" also
       covered the broadcast context, so the ONU build could neither load
       nor switch a broadcast key.
     - interface
     - The broadcast context keeps its own address, the broadcast bit. Only
       unicast ONUs other than 0 are bad arguments.
     - ``test-onu-errors`` (bad argument for ONUs 1, 2, 100 and 127);
       ``test-port_ctrl`` bad argument cases; broadcast loads and switches in
       ``test-onu-bcast_rekeys`` and ``test-link``
   * - O4
     - Broadcast is DS only. A US half of a broadcast switch that is never
       taken would refuse every later announcement and reload, so broadcast
       keys could be rotated once only.
     - hang
     - None new in the logic. The existing rule takes a switch in a direction
       when its confirmed frame count reaches F, before a command is judged,
       so US frame marks, which the framer sends every frame, take the US
       half.
     - ``test-top-bcast_rekeys`` (default build), ``test-onu-bcast_rekeys``,
       ``test-link`` (three broadcast rekeys in a row each); ``test-port_ctrl``
       rekey cases in both roles
   * - O5
     - A framer restart correctly drops fragments, so "every payload comes
       back" fails on correct RTL. Burst marks of owner 0 make every US
       fragment a burst error at the OLT. A direction bit stuck at 0 in the
       shared RTL gives both ends the same keystream, so payloads return
       while DS and US reuse counter blocks under one key.
     - test design
     - The pass rule is "back unchanged, or counted in exactly one drop
       counter of one engine as the model predicts". The line model maps
       owner 0 to the ONU's index at the OLT and checks that no keystream
       block repeats on the line under one key.
     - ``test-link``; ``test-link-dirbug`` (the deliberate direction-bit bug on a
       copy of the RTL, caught by the keystream check)
   * - O6
     - Each end's confirmed counts lag the other's by the link delay, so an
       announcement one frame ahead can be accepted at one end and refused
       at the other.
     - minor
     - The link test announces with F four frames ahead of the newer count and
       checks both result codes.
     - ``test-link``
   * - O7
     - The ONU's DS input carries every ONU's fragments, so each one not in
       its classifier raises the port-ID count and interrupt in normal
       traffic.
     - minor
     - This is the ONU's normal filtering. The specification says so, and the
       tests set the port-ID policy and leave its interrupt off as ONU
       software would.
     - ``test-top-onu`` (other ONUs' port IDs on DS in most tests, cover group
       ``rx_frames_cg``); ``test-onu-us_drop`` (flagged); ``test-link`` (port-ID
       drops at the ONU)
   * - O8
     - "Upstream is never stalled" and "downstream may backpressure" read
       wrongly for the ONU, and the OLT harness must now tie the new
       m_us_tready_i high.
     - minor
     - The specification states both rules by role. The testbench and the top
       level assert that a receive output's TREADY input is high, and that a
       receive input's TREADY is high out of reset.
     - every top-level test (``lve_tb_top`` assertion and scoreboard check)
   * - G1
     - On one 25G port a repair takes an idle merge slot and leaves two empty
       slots, an aged command and its bubble take the next two, and receive
       ops of 8-byte fragments started at cycles 0, 2 and 5 go first. A
       transmit op whose beat arrived at cycle 0 enters the merge at cycle 7,
       which leaves about 2 cycles of block-0 slack, and at a beat a cycle
       every later block of the fragment inherits it.
     - deadline miss
     - The CB generator offers its request straight from its queue heads, so
       block 0 enters a pipeline a cycle earlier in every build, and a
       transmit op that has waited more than 5 merge cycles goes ahead of
       receive. The merge search under the 25G contract gives waits of 7
       (transmit) and 3 (receive), so block 0 keeps 3 cycles of slack at 25G
       and 5 at 10G.
     - ``test-25g-merge_worst`` (in ``coverage-25g``); ``test-top-merge_worst``;
       ``test-ks_sched`` 25G phases; ``make load-25g``; the merge search
       ``dv/unit/port_ctrl/merge_wait.c`` (``make bounds``); ``test-port_merge`` (the search's worst
       sequence replayed)
   * - G2
     - 8-byte receive fragments at the 25G contract rate start 18 packets in
       the 48 cycles before the first one leaves, so 16 receive records,
       decisions and ring slots run out on legal traffic.
     - data loss
     - Receive records, decisions and ring are sized from the densest legal
       receive traffic: 24 entries each in the 25G build.
     - ``test-25g-rx_dense`` (in ``coverage-25g``); ``test-top-rx_dense``;
       ``make load-25g`` (dense 8-byte stretches and realigned tails)
   * - G3
     - Four receive ports can present a block each in one cycle, and a
       realigned tail two beats of one port a cycle apart, so a backlog bound
       built on the average receive demand is optimistic.
     - minor
     - The specification states the 25G receive contract as a bound on the
       line bytes of any window of cycles, and the testbench checks every
       25G receive input against it. The transmit backlog of 48 was checked
       against receive at that bound by a cycle model of the keystream path
       (``dv/unit/ks_sched/admission.c``, ``make bounds``), which is a search, not a
       proof.
     - ``test-ks_sched`` 25G phases (every receive port at its window
       bound); ``make load-25g``; the window check of ``lve_tb_line_check``
       in every 25G test
   * - G4
     - With frames of at most 524,280 bytes the next free index never reaches
       2^16, so the roll-over to (f + 1, 0) is a branch that no test reaches.
     - minor
     - The roll-over is gone. The index is 16 bits, a cleared mark is (0, 0)
       in place of a valid bit, and an assertion states that the next index
       stays below 2^16.
     - ``test-top-max_frame`` (every build); ``test-port_ctrl`` end-of-frame
       case; ``make formal`` (reuse guard jobs with the 16-bit index)
   * - C1
     - Secure software places a 48-byte DS message for port 2, ONU 9 in the
       buffer. Before its secure CMD write a non-secure master rewrites the
       direction argument to US (or the length to 16, or the ONU to 10), and
       the engine signs a message that software never meant.
     - security
     - Every argument of opcodes 8 to 11 sits in registers of their own that
       take secure privileged accesses only, and is captured at the CMD
       write. The buffer and MIC registers take the same accesses.
     - ``test-top-mc_access`` (a non-secure rewrite of each argument before a
       secure CMD write, non-secure access to every new register and
       opcode), in every build
   * - C2
     - A zeroize of port 0 clears its session-key valid bits and starts its
       sweep, a session-key load for ONU 127 is accepted, and the sweep then
       writes the zero key into its row, which reads valid and clean.
     - security, if reachable
     - Not reachable as built, because one command runs at a time and the
       zeroize command stays busy until its session rows are overwritten.
       The specification states both.
     - ``test-mc`` (a load after a zeroize of its port); ``test-top-mc_zeroize``
       (a derive after a zeroize under traffic gives no session key)
   * - C3
     - The scrub reads row r, finds a single flip and schedules its
       write-back. A session-key load of row r lands in the next cycle, and
       the write-back then puts the old key back under the new valid bit.
       After a zeroize the same race restores an erased key.
     - security
     - A scrub step is atomic with respect to commands. A command written
       during a step is accepted and starts when the step ends.
     - ``test-mc`` (a session-key load, a zeroize and a derive requested in
       each cycle of a scrub step that repairs their row)
   * - C4
     - A non-secure master loads the all-zero key from the cleared key
       registers into ONU 9's free slot B and announces a switch to it, and
       ONU 9's DS traffic leaves under the zero key.
     - security
     - The CMD writes of opcodes 5 to 11 take secure privileged accesses only,
       and a key load or session-key load is refused with bad argument unless
       all four key registers were written since they were last cleared.
       Existing tests write their commands as secure privileged accesses.
     - ``test-top-mc_access`` (non-secure key load, announce and zeroize; a
       load with the key registers not rewritten), in every build; every
       existing test that loads keys
   * - C5
     - A MIC check over 2,048 bytes starts at t = 0. A zeroize written at
       t = 100 ends with PSLVERR, and the keys stay usable for about 2,900
       more cycles.
     - minor
     - A zeroize CMD write during a MIC command aborts it with result
       aborted, clears the core and starts the zeroize.
     - ``test-mc`` (a zeroize aborting a MIC at several points);
       ``test-top-mc_zeroize``
   * - C6
     - A double flip in row r, then a derive. If the derive reads r first it
       ends uncorrectable, and if the scrub got there first and cleared
       valid it ends with no session key.
     - minor
     - A poisoned bit per session-key row, cleared by a load or a zeroize,
       so the result is session key uncorrectable either way.
     - ``test-mc`` (double flips found first by a command and first by the
       scrub); ``test-top-mc_ecc``
   * - C7
     - A flat map of the class counters would need more than the 2,048 bytes
       below 0x800.
     - minor, not reachable as built
     - None needed. The counters are read through a select register and the
       map ends at 0x1B4, so 0x800 to 0xFFF is free for the buffer.
     - ``test-top-mc_access`` (the unmapped range and the buffer window)
   * - C8
     - A 16-byte self-test vector ends on a complete block and uses K1 only,
       so a fault in K2 passes the self-test while every MIC of a length
       that is not a multiple of 16 is wrong.
     - minor
     - The self-test runs the 16-byte and the 40-byte examples of RFC 4493.
     - ``test-mc-k2fault`` (a deliberate K2 fault on a copy of the RTL fails
       the self-test)
   * - C9
     - After a derive the core's key register holds the last round key of
       the session key, from which the key schedule runs back to the session
       key, and the state holds the data key. A zeroize clears neither.
     - minor
     - The core's state, key, subkey and chaining registers are cleared at
       the end of every command, by an abort and by a zeroize.
     - the sequencer's assertion that they are zero while no command runs,
       in ``test-mc`` and every top-level test
   * - M1
     - The last round's affine map, ShiftRows and AddRoundKey are moved after
       its stage B register for timing, so each output bit is the XOR of four
       S-box output shares and four round-key shares. One glitch-extended
       probe on that bit sees both in clear, and the ONU knows its transmit
       keystream, so the last round key and then the key follow.
     - serious
     - The last round's stage B register holds the shares of the finished
       block only, and the output register is the XOR of those four
       registers and of nothing else. The core's round registers hold every
       round of a block, so its result register XORs their shares only
       through a gate that a flop opens in the last step.
     - ``make cone`` (the output register's fan-in cone holds only the last
       round's state share registers), with ``make cone-bug`` on a copy
   * - M2
     - Reset is pulsed under traffic. The generator restarts from its fixed
       value while the grant registers in front of a pipeline, which are not
       reset, still hold a key and a counter block. The input stage splits
       them every cycle under the known reset masks, and no key load follows,
       so the seeding rule never applies.
     - serious
     - In a masked build the pipeline and core input stages take a zero key
       and block unless their valid bit, cleared by reset, is set.
     - ``test-onu-masked_reset`` and ``test-smoke_masked-masked_reset``
       (reset in mid-traffic with keys in flight), with the pipeline's
       assertion that the input stage recombines to zero while not valid
   * - M3
     - Entry masks take 768 bits a cycle and the refresh 480. One Trivium
       state gives 64 bits a cycle in one logic level, and 1,248 bits from one
       state need about 20 levels in series, far past 1.876 ns.
     - serious
     - Twenty Trivium instances of 64 bits a cycle keyed from one seed with
       distinct IVs, an output register for the fan-out, and a shadow set
       that warms up on a reseed while the running set keeps giving bits.
     - ``make mask-synth`` (the generator at 533 MHz, its cells reported);
       ``test-rng``; ``test-onu-reseed_traffic``
   * - M4
     - A cubic layer needs 28 GF(2^8) multipliers, about 6,700 cells a masked
       S-box and 135,000 a round with 2,048 share flops, past the layout's
       unit size.
     - minor
     - The ONU layout takes a masked round as a unit, or one masked S-box
       with both layers and its registers if the round will not finish. The
       masked pipeline and management unit are synthesized and timed whole.
     - ``make pnr-onu`` and ``make synth SYNTH_TOP=lve_top_onu``
   * - M5
     - About 24,500 register-bit tests, each passing 4.5 with no leak with a
       chance of 6.8e-6, give 0.17 false exceedances a run, so about one seed
       in seven fails, and a failing seed cannot be swapped for one that
       passes.
     - serious
     - The threshold stays 4.5, and a point counts as leaking only if it
       passes 4.5 with the same sign in two runs on independent seeds. The
       copies with deliberate test bugs must exceed it in both runs.
     - ``make leakage`` and ``make leakage-bugs``
   * - M6
     - After reset software writes only the last SEED word. The generator
       takes 32 unknown bits and sets seeded, so keys load under one of 2^32
       computable mask streams.
     - minor
     - As for KEY0 to KEY3, the SEED3 write takes the seed only if the other
       three words were written since the last take. Otherwise it ends with
       PSLVERR and changes nothing, and the words clear after each take.
     - ``test-onu-seed_partial`` and ``test-smoke_masked-seed_partial``
       (a seed with one word not rewritten is refused, and a key load after
       it is still refused)
   * - M7
     - The plan split ``block ^ key`` at the masked entry, so the pipeline
       and the core formed the first AddRoundKey on one net before the split,
       and that net toggled in clear with every counter block and every CMAC
       input block. The leakage test cannot see it, because it probes
       registers and S-box outputs, and a fixed block cannot tell a leak of
       the block from one of the block XOR the key.
     - serious
     - The block and the key are split apart with their own masks and
       registered, and the key shares are added to the block shares share
       by share after those registers, at the first round's stage A input in
       the pipeline and at the core's first step. Latency is unchanged.
     - ``make cone`` (no register or output of the synthesized masked
       pipeline and core has both a key input and a block input in its cone)
       and ``make cone-bug`` (the copy with the old entry, a deliberate test
       bug, fails it); ``test-aes_mask_pipe``, ``test-mc_onu``,
       ``make leakage``, ``make leakage-bugs``
   * - E1
     - A 25G transmit port takes twelve two-beat header-error fragments at a
       beat a cycle and then an encrypted one. Each error decision leaves
       the CB generator only in a cycle with no tick, so the port falls a
       cycle behind per fragment, and the encrypted fragment's block 0 is
       requested past its deadline and dropped.
     - data loss
     - Every tick carries whether its beat ends the fragment, and a decision
       leaves with that tick. The admission model sends fragments taken as
       received and must find misses with the old pairing.
     - ``test-ks_sched``, ``test-25g-error_run``, ``make bounds``
   * - E2
     - A fragment of 16,384 taken bytes (a length fault with a full last
       beat, or a header error carrying more bytes) is counted modulo 2^14,
       so the byte counters lose 16,384 bytes.
     - serious
     - The per-fragment byte sums hold the longest frame, 524,280 bytes,
       which the specification states as the bound of an error fragment.
     - ``test-combine``, ``test-err_stats``, ``test-top-long_error``
   * - E3
     - A zeroize CMD write two or three cycles after a keyed fragment's beat
       starts the sweep while the fragment updates its mark, so two writes
       meet on the reuse guard and the guard's assertions fire.
     - minor
     - The reuse guards sweep their marks a cycle behind the key store.
     - ``test-port_ctrl``, ``test-top-zeroize_race``
   * - E4
     - An ECC_CTRL write between a session-key scrub visit and the pass
       pulse three cycles later is not seen as an interval change, and the
       pass period assertion fires on legal input.
     - minor
     - The assertion takes the interval of each spacing at the visit that
       starts it.
     - ``test-mc``, ``test-mc_onu``, ``test-onu-scrub_interval``
   * - E5
     - An ECC_INJECT write two to four cycles after an accepted zeroize CMD
       write is cleared when the zeroize reaches the key store, so the next
       key load is not flipped.
     - minor
     - Error injection is disarmed at the zeroize CMD write, and the key
       store disarms only at a load.
     - ``test-port_ctrl``, ``test-top-inject_zeroize``
