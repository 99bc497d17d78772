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
direction, ``DIR``.

Timing contract
---------------

A beat accepted at the input in cycle ``t`` appears on its combine unit's beat
port in cycle ``t + INTAKE_BEAT_DELAY`` (2) and leaves at ``t + 48``. The
cycle stamp is an 8-bit counter from the top, the same value in every unit.

* The intake pushes a fragment's op in cycle ``t + 1`` or ``t + 2`` after its
  first beat. The port control pipeline delivers the decision at most 14
  cycles after the op push. The combine unit needs it before the first beat's
  release.
* A tick for every accepted beat that starts a block (beat index even) carries
  the beat's input stamp. The deadline of the block's request is ``stamp +
  KS_DEADLINE_OFFSET`` (23).
* A request granted in cycle ``g`` enters a pipeline in cycle ``g`` and its
  result is on the pipeline output in cycle ``g + AES_LATENCY`` (22). The
  combine unit writes it into its ring so that a beat with output cycle ``g +
  25`` or later can use it. A grant at the deadline therefore serves its beat.

Credits
-------

The intake owns one counter per credit and stops accepting (DS) or starts the
contract rule (US) when one runs out. Each return is a one-cycle pulse, at
most one per source per cycle.

============  ===================  ==================  =============================
credit        taken by the intake  returned by          pulse
============  ===================  ==================  =============================
FIFO entry    every beat           combine              ``fifo_pop``
record        every fragment       combine              ``record_free`` (last beat gone)
op queue      every fragment/mark  port control         ``op_pop``
decision      every fragment       CB generator         ``dec_pop``
ring slot     every tick           CB generator         ``ring_cancel`` (block not requested)
ring slot                          combine              ``ring_free`` (slot freed)
DS backlog    every DS tick        keystream scheduler  granted or cancelled (internal)
============  ===================  ==================  =============================

The US FIFO keeps one entry in reserve for a contract terminator.

Unit interfaces
---------------

``lve_intake #(CFG, DIR)``, one per port-direction, holds the frame and burst
tracker (``lve_frame_tracker``) and the fragment checks of classes 1 to 4,
the length rule and the credits.

===================  ====  =============================================
port                 dir   meaning
===================  ====  =============================================
s_tvalid_i ...       in    the input stream, TUSER as ``lve_tuser_t``
s_tready_o           out   DS only, tied high and unused on US
ready_i              in    engine initialized and self-test passed
frame_len_i          in    frame length register of the direction
stamp_i              in    cycle stamp
op_valid_o, op_o     out   ``lve_op_t`` to the port's merge lane
op_pop_i             in    credit return
beat_valid_o, beat_o out   ``lve_beat_t`` to the combine unit
tick_valid_o, tick_o out   ``lve_tick_t`` to the CB generator (and DS backlog)
fifo_pop_i           in    credit returns
record_free_i        in
dec_pop_i            in
ring_cancel_i        in
ring_free_i          in
backlog_ok_i         in    DS: the engine backlog has room for this cycle
stat_valid_o, stat_o out   ``lve_stat_ev_t`` for drops seen at intake
===================  ====  =============================================

Records are numbered by a running fragment counter modulo the record count,
so the combine unit and CB generator see them in order. Marks take a FIFO
entry and an op but no record.

``lve_port_ctrl #(CFG)``, one per port, merges US, DS and command ops (US
first, then DS, then commands; a command that has waited 8 cycles goes next)
into one in-order pipeline: hash, classify (``lve_pid_classifier``), select
(``lve_switch_sched``), key (``lve_key_store``, two ``lve_reuse_guard``) and
decide. It keeps each direction's frame state (confirmed count and whether
one exists) from the ops that pass the merge.

=====================  ====  ===========================================
port                   dir   meaning
=====================  ====  ===========================================
ds_op_valid_i, ds_op_i in    DS lane, ``lve_op_t``
us_op_valid_i, us_op_i in    US lane
ds_op_pop_o            out   credit return to the DS intake
us_op_pop_o            out   credit return to the US intake
cmd_valid_i, cmd_i     in    ``lve_cmd_t``, held until cmd_ready_o
cmd_ready_o            out
rsp_valid_o, rsp_o     out   ``lve_cmd_rsp_t``, one pulse per command
us_policy_i            in    US policy bits, one per class
ds_dec_valid_o         out   ``lve_decision_t`` per fragment, in order
ds_dec_o               out
us_dec_valid_o         out
us_dec_o               out
init_done_o            out   reset clearing sweep finished
zeroizing_o            out   a zeroize sweep is running
=====================  ====  ===========================================

``lve_cb_gen #(CFG, DIR)``, one per port-direction, pairs each tick with its
fragment's decision (both arrive in fragment order) and either requests the
block (``ACT_CRYPT``) or cancels it. It numbers ring slots by a running count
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
cancel_o            out   ring credit return, and DS backlog return
==================  ====  ===========================================

``lve_ks_sched #(CFG)`` keeps a short queue per port-direction and grants up
to ``CFG.pipelines`` requests a cycle, earliest deadline first, US before DS
on equal deadlines, then by rotating port order, at most one per
port-direction. A US request already past its deadline is discarded and
reported to the combine unit. It also keeps the DS backlog and the issued
count of every pipeline.

``lve_aes_pipe #(tag_t)``, ``CFG.pipelines`` instances, one block per cycle,
latency ``AES_LATENCY``, tag ``lve_ks_tag_t``.

``lve_combine #(CFG, DIR)``, one per port-direction: delay FIFO, keystream
ring, decision records, XOR and output register. It consumes ring slots in
order, one per block of each ``ACT_CRYPT`` fragment, for every beat that
reaches it (sent or discarded), and frees a slot only when its block has
arrived or was discarded and the consumer has passed it.

==================  ====  ===========================================
port                dir   meaning
==================  ====  ===========================================
beat_valid_i        in    ``lve_beat_t``
dec_valid_i, dec_i  in    ``lve_decision_t``
ks_valid_i          in    keystream block for ``ks_slot_i``
ks_slot_i, ks_i     in
discard_valid_i     in    the request for ``discard_slot_i`` was dropped
m_t*                out   the output stream, m_tready_i on DS only
fifo_pop_o          out   credit returns
record_free_o       out
ring_free_o         out
stat_valid_o        out   ``lve_stat_ev_t``, one per fragment outcome
==================  ====  ===========================================

``lve_apb_regs``, ``lve_err_stats`` and ``lve_selftest`` sit beside the
datapath. The top level owns the cycle stamp, the reset synchronizer, the
routing of pipeline results to the combine units by tag, and the self-test
multiplexer in front of the pipelines.
