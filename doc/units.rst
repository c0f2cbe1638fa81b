Unit interfaces
===============

Troilite-LL is built from per-path slices (``tro_path``) and a set of shared units joined in ``tro_top``. This page fixes the ports between units and the timing each unit promises at them. What the block shows at its own ports is specified in the interface specification. Widths, field positions and encodings come from ``rtl/tro_defs.vh``, and the buses below that carry several fields (ACK records, windows, descriptors, replay references, commits, releases, soft events) are laid out there.

Every unit takes ``clk`` and the synchronous active-low ``rst_n``. Per-path units also take ``restart``, the path restart. While either is active a unit clears its control state (valid bits, counters, pipelines, lock), accepts nothing on its input ports and presents nothing on its outputs. It works normally from the first cycle after. RAM contents survive both.

Path datapath
-------------

Receive adapter
~~~~~~~~~~~~~~~

``tro_rx_adapter`` takes one PHY beat per cycle with ``s_rx_valid`` and hands deskewed block beats to the hard decoder.

Each lane is searched for its alignment marker. A lane locks after two matches exactly 1,025 of its words apart, and loses lock after three consecutive misses where a marker was due. The path is locked when all four lanes are locked and their markers arrive within 16 beats of each other. A wider spread pulses ``deskew_error`` and the lanes search again.

While locked, every data beat leaves once with ``m_blk_valid``, the lanes aligned, and ``m_blk_beat`` counting 0 to 7 through each block. The first data word after a marker is beat 0. Markers are not passed on. A beat leaves at most 3 cycles after its last lane word arrived. When lock falls in the middle of a block, ``m_blk_abort`` pulses once and the decoder drops the partial block. ``lock_lost`` pulses when lock falls.

Hard decoder
~~~~~~~~~~~~

``tro_hard_decoder`` decodes each block with two row-then-column passes of SEC-DED on hard decisions and streams the corrected frame to link receive.

.. list-table::
   :header-rows: 1

   * - Port group
     - Behaviour
   * - ``s_blk_*``
     - Beats 0 to 7 in order, gaps allowed, a block as often as every 8 cycles. ``s_blk_abort`` drops the partial block. ``epoch`` is sampled with beat 0.
   * - ``m_frame_*``
     - Exactly eight 456-bit frame beats per completed block on consecutive cycles, at a fixed latency.
   * - ``m_verdict_*``
     - One verdict with frame beat 7: ``ok`` or ``escalate`` (exactly one), bits corrected over both passes (saturating at 255), and the 4-bit arrival number of the block. At most 22 cycles after beat 7 arrived.
   * - ``m_esc_*``
     - After an escalate verdict, a request tagged ``{epoch, 3'b000, arrival}``. The queue answers with one ``grant`` or ``refuse`` in a cycle where the request is high. After a grant the eight hold words follow with valid and ready.
   * - ``esc_drop_*``
     - The escalation of this arrival ended without reaching the queue (refused, or its hold slot was needed before the copy finished).

Received shortened bits are replaced with zero before decoding. A correction that points at a shortened bit, and a double error, leave the word as it is. A block whose syndromes are all zero on arrival passes unaltered.

Every valid and ready pair in this page follows the usual stream rule: once valid is high, it stays high and the data stays stable until ready is seen. The fields of a transfer (beat numbers, counts, tags, arrival numbers) are defined only while its valid is high, and control outputs are known in every cycle after reset. The decoder offers one escalation at a time, in arrival order.

The fixed latency is 18 cycles: frame beat b leaves 11 + b cycles after the cycle in which beat 7 arrived, and the verdict comes with frame beat 7. The bits-corrected count adds every correction of the four half-passes, so a bit corrected twice counts twice. A valid beat in the same cycle as ``s_blk_abort`` is dropped with the partial block.

The soft hold keeps the raw beats (data in the low 512 bits, reliabilities above) of the last six blocks. Arrival writes are never delayed, and escalation copies use the free cycles. A copy whose slot is about to be overwritten ends with ``m_esc_abort``, and a request still waiting is withdrawn, each with an ``esc_drop`` pulse. A restart drops every block inside the decoder without a verdict or a drop pulse.

Product-code encoder
~~~~~~~~~~~~~~~~~~~~

``tro_pc_encoder`` takes frame beats 0 to 7 from link transmit and sends encoded beats to the PHY. On beat 7 only the low 8 bits are used. After reset or restart the first beat out is a marker, then 1,024 data beats, then a marker, and so on. A marker goes out as soon as it is due. Beat 7 of a block carries row 56 and the column parity rows. An accepted frame beat appears at ``m_tx`` at most 2 cycles later when ``m_tx_ready`` stays high and no marker is due.

Link layer and shared units
---------------------------

The units below have their ports fixed in ``rtl/`` and are not built yet. Their outputs are held inactive, and ``tro_esc_queue`` refuses every escalation.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port groups
   * - ``tro_link_rx``
     - Frame and verdict from the hard decoder, escalation drops, soft result events, the flit store write port with commit and outcome, received ACK records (one per bundle position), credits, link-state word, receive health and control flit content, the path's receive window.
   * - ``tro_link_tx``
     - Descriptors of new flits, replays assigned to the path, the flit store read port, the replay data bus, transmissions recorded by the replay buffer and the copy into its RAM, the windows, credits and link-state word to send, frame beats to the encoder.
   * - ``tro_replay_buffer``
     - ACK records for the path from every link receive, transmissions, the data RAM write and read ports, data-entry ACK and replay-mark events exchanged between paths, replay requests of marked entries, freed entries, room and drain status.
   * - ``tro_esc_queue``
     - Escalation copies from eight paths, loads into the two soft decoders.
   * - ``tro_soft_decoder``
     - Eight hold words in, eight frame beats and the outcome out.
   * - ``tro_soft_rx``
     - The decoders' output through its own flit check into the flit store's ninth writer port, and a result event for the path that sent the block.
   * - ``tro_flit_store``
     - Nine writer ports with commit, eight reader ports, in-order release to the switch, cumulative credits per bundle and VC.
   * - ``tro_switch_sched``
     - Releases from the flit store, downstream credits, freed replay entries, output room, one grant per cycle.
   * - ``tro_multipath_sched``
     - Grants from the switch and replay requests in, descriptors and replays per path out, wake requests.
   * - ``tro_path_manager``
     - Configuration, PHY power handshake, health and drain inputs, path states and weights, restart and epoch control, link-state content, bundle initialization.
   * - ``tro_csr``
     - APB slave, configuration out, status and counter events in, ``irq``.

Write and read ports of the flit store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A writer raises ``m_wr_req`` and waits for ``m_wr_grant``, which comes with the slot. It then streams the six payload beats on consecutive cycles, one bank after another. When the flit check has finished it sends one commit, with ``keep`` low to free the slot or high with the bundle, VC, BSN and destination, and gets one outcome (stored, duplicate, beyond credit or old duplicate) with ``m_commit_done``. A reader raises ``m_rd_req`` with the slot, and after ``m_rd_grant`` receives six beats on consecutive cycles. The slot is freed and its credit returned once the read ends.

Payload word k of a slot holds frame bits 64 + 512k upward, so link receive can emit word k with frame beat k + 1 and write while the final decoder pass is still running.
