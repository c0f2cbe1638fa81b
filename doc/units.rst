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
     - The escalation of this arrival ended without reaching the queue (refused, its hold slot was needed before the copy finished, or the path restarted). Every pulse, a restart's included, counts in the path's ``OVERFLOW`` counter.

Received shortened bits are replaced with zero before decoding. A correction that points at a shortened bit, and a double error, leave the word as it is. A block whose syndromes are all zero on arrival passes unaltered.

Every valid and ready pair in this page follows the usual stream rule: once valid is high, it stays high and the data stays stable until ready is seen. The fields of a transfer (beat numbers, counts, tags, arrival numbers) are defined only while its valid is high, and control outputs are known in every cycle after reset. The decoder offers one escalation at a time, in arrival order.

The fixed latency is 18 cycles: frame beat b leaves 11 + b cycles after the cycle in which beat 7 arrived, and the verdict comes with frame beat 7. The bits-corrected count adds every correction of the four half-passes, so a bit corrected twice counts twice. A valid beat in the same cycle as ``s_blk_abort`` is dropped with the partial block.

The soft hold keeps the raw beats (data in the low 512 bits, reliabilities above) of the last six blocks. Arrival writes are never delayed, and escalation copies use the free cycles. A copy whose slot is about to be overwritten ends with ``m_esc_abort``, and a request still waiting is withdrawn, each with an ``esc_drop`` pulse. A restart drops the blocks still in the pipeline without a verdict, and ends each escalation that has not finished its copy with an ``esc_drop`` pulse, one a cycle within seven cycles of the restart (a copy in progress also gets ``m_esc_abort``).

Product-code encoder
~~~~~~~~~~~~~~~~~~~~

``tro_pc_encoder`` takes frame beats 0 to 7 from link transmit and sends encoded beats to the PHY. On beat 7 only the low 8 bits are used. After reset or restart the first beat out is a marker, then 1,024 data beats, then a marker, and so on. A marker goes out as soon as it is due. Beat 7 of a block carries row 56 and the column parity rows. An accepted frame beat appears at ``m_tx`` at most 2 cycles later when ``m_tx_ready`` stays high and no marker is due.

Link layer and shared units
---------------------------

The table lists the port groups of the link layer and the shared units. The
sections after it fix what each group carries and when.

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
     - Nine writer ports with commit, eight reader ports, in-order release to the switch, cumulative credits per bundle and VC with the pulse that zeroes them.
   * - ``tro_switch_sched``
     - Releases from the flit store, downstream credits, freed replay entries, output room, one grant per cycle.
   * - ``tro_multipath_sched``
     - Grants from the switch and replay requests in, descriptors and replays per path out, wake requests, and per path its state, health figure and bundle position for the replay choice.
   * - ``tro_path_manager``
     - Configuration, PHY power handshake, health and drain inputs, the ACK records of every link receive, path states and weights, restart and epoch control, link-state content, bundle initialization and the store's credit zeroing.
   * - ``tro_csr``
     - APB slave, configuration out, status and counter events in, ``irq``. Its modules are described in `Register block`_.

Path control
~~~~~~~~~~~~

The path manager drives these signals for every path, from registers. The one exception is ``bundle_running``, which also reflects a link-state word offered in the same cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``path_restart``
     - High while the path is DOWN or STANDBY. The receive adapter, the hard decoder and link transmit hold their control state cleared. Link receive clears its window but keeps its pending blocks. The replay buffer keeps its data entries, their marks and its RAM port for other paths' replays.
   * - ``path_down``
     - High while the path is DOWN. In the first cycle of it the replay buffer handles every open PSN entry as a timeout, and it holds the PSN window empty after that.
   * - ``tx_enable``
     - The transmitter is on: the path is powered and neither DOWN nor STANDBY. Link transmit sends blocks back to back while it is high and drives ``m_frame_valid`` low otherwise.
   * - ``tx_epoch``
     - The path's transmit epoch, sent in every header and control flit.
   * - ``rx_enable``, ``rx_epoch``
     - ``rx_enable`` rises when the end accepts the partner's restart request, with ``rx_epoch`` the partner's new epoch, and falls with DOWN or STANDBY. While it is low no PSN is marked and no ACK record, credit or receive health is passed on.
   * - ``bundle_running``
     - The bundle of the path is running (neither requesting nor answering). In the cycle in which link receive offers the flit that ends answering (a word with ``INIT`` clear, or any data flit), the manager already shows the bundle running, so that flit's data is kept.
   * - ``path_flush``
     - One-cycle pulse when the path's bundle is initialized or times out. The replay buffer frees every data entry of the path and drops every mark.

The top derives ``path_flush`` of path p from ``bundle_init`` and ``bundle_flush`` of its bundle.

Health events
~~~~~~~~~~~~~

The path manager folds each path's verdicts (``verdict_*``), ``stat_nak_sent`` of its link receive and ``stat_timeout`` of its replay buffer into the health figure. It also sees every ACK record that link receive hands to the replay buffers (``ack_valid`` and ``ack_rec``, one per bundle position), and reads only their epoch and base.

The replay timer expiries of a path are counted in a run. The run ends, and its count returns to zero, when the path goes DOWN or when the path sees an ACK. An ACK for path p is a record for p's bundle position from any link receive of the bundle, with p's transmit epoch and a base newer than the base of the last such record (zero after a restart of p), in a cycle in which p's ``window_empty`` is low. A record that repeats the base acknowledges nothing new, so the records of a partner whose window is stuck do not end the run. An older base is remembered without ending the run, because a timeout or a flush can move the partner's base by 64 or more at once, and it must not hide the ACKs that follow. Once the count reaches ``DOWN_TIMEOUTS`` the path goes DOWN. For example, with the default of 4, a path that still gets new flits but delivers none of them goes DOWN at its fourth expiry, about 4,800 cycles after its last ACK.

Receive silence
~~~~~~~~~~~~~~~

The path manager times receive silence on every path. The timer is held at zero while the path's ``lock`` is low, and it restarts at every ``m_ls_valid`` of the path's link receive, which pulses for each hard-decoded flit that passes the CRC and kind checks, data or control, whatever its epoch. Each other locked cycle adds one. When the timer has reached ``cfg_silence_limit`` in a cycle in which the path is WAKING, usable or DRAINING and still locked, the path enters DOWN in the next cycle, with ``ev_down``, just as after ``lock_lost``. A soft event never restarts the timer. With the limit at 512, for example, a partner that keeps its markers going but sends no good block takes the path DOWN about 512 cycles after the last good one.

Path manager modules
~~~~~~~~~~~~~~~~~~~~

``tro_path_manager`` keeps the per-path state machines and the ACK tracking of the replay timeout run, and instantiates the modules below. They are joined by name and have no timing of their own at the manager's ports.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tro_pm_restart``
     - One per path. The PHY power handshake with its rise and fall timeouts, the restart exchange while WAKING (accept, mismatch, an answer seen with the record of the new epoch, a second request after the partner restarted, finish), the transmit and receive epochs, ``tx_enable``, ``rx_enable`` and the receive silence timer. It takes the path's next state back from the state machine.
   * - ``tro_pm_bundle``
     - The bundle initialization exchange (requesting, answering, the hold of ``INIT_ACK`` until the store has zeroed the credits, and the 1,024-cycle guard), the bundle timeout with its ``bundle_flush`` and ``bundle_init`` pulses, ``bundle_running``, the wake of every parked path when a bundle loses its last usable path, and the usable and parked positions per bundle.
   * - ``tro_pm_link_state``
     - The own link-state word per bundle with its 8-bit change counter and 16-cycle hold, and the partner view from received words, with credit qualification.
   * - ``tro_pm_health``
     - The health figures, the own-degraded flags with their hold, the run of replay timeouts, and the receive-health reports sent to and received from the partner.
   * - ``tro_pm_park``
     - The bundle load, the choice of the path to drain and the wake of parked paths on demand.

The manager works from registered copies of every path's bundle and position, one for each group of readers, and from a registered copy of the time limits ``cfg_holdoff``, ``cfg_wake_timeout``, ``cfg_power_timeout`` and ``cfg_drain_limit``, so a new value takes effect one cycle after it arrives. Software changes a bundle or position only while the path is DOWN, and such a path receives nothing. The outputs that carry the bundle or position (``ctl_info_out``, ``ls_word_out``, ``partner_tx_state``, ``partner_park``, ``credit_load``) follow the configuration itself.

Received link-state words are applied in path order within the cycle, as the interface specification requires, but ``tro_pm_link_state`` does not walk the paths one after the other. Once a word is applied, the next word applied in its bundle is the first higher one that is forced (``INIT``, or ``RESTART`` for its own position) or newer than or equal to it, whatever the newest counter was. The successor of every word, and the words that each chain of successors reaches, therefore come from the received words alone. The newest counter of a bundle only picks the first word of the bundle that is forced or newer than or equal to it, and the last word of the chain from there becomes the newest counter and the partner view. A flit's credit is judged against the last applied word below it in the bundle, or against the newest counter when there is none. For example, with a newest counter of 10 and words on paths 1, 4 and 6 of one bundle with counters 9, 12 and 11, the chain starts at path 4 and ends there. Path 6 is judged against 12, so its credit is not taken and 12 becomes the newest counter. A bundle has at most four enabled paths, so a chain has at most three steps.

Clock gates
~~~~~~~~~~~

The path manager stops a slice's clock (``slice_clock_enable`` low) only while the path is STANDBY with no pending block, and only from the 32nd cycle after it entered STANDBY with ``path_restart`` high. Every unit of the slice presents nothing on its outputs while restarted, and the transfers that a restart lets finish (a granted store read, a store write already requested and its commit) must end within those 32 cycles. So every slice output that ungated logic reads (valids, requests, readies of taken transfers and event pulses) is already low when the clock stops, and the slice holds these low values while it is stopped. Nothing is counted twice, and the top masks nothing. Events sent to a stopped slice are lost, which is safe because a parked path has no data entry in use, no open PSN entry and no pending block. The clock runs again from the cycle in which the path leaves STANDBY, and through every reset.

A soft decoder's clock runs while the decoder is busy or is offered a load, and an idle decoder has its output valid low. The top's checker (``tro_top_chk``) asserts both rules for every slice and decoder.

Link receive
~~~~~~~~~~~~

A hard-decoded frame whose CRC passes and whose ``KIND`` is 0 or 1 is taken. Link receive streams the payload of every frame whose header shows a data flit into a flit store slot while the final pass runs, and holds two frames against the store's write wait. A frame that fails its checks, or turns out not to be a data flit, is committed with ``keep`` low. After the commit outcome it marks the PSN of a data flit whose epoch is ``rx_epoch``, while ``rx_enable`` is high and the outcome is not beyond credit. A data flit that arrives while ``bundle_running`` is low is committed with ``keep`` low and counted with ``stat_duplicate`` low and ``stat_beyond`` low.

Link receive raises ``m_wr_req`` in the cycle after beat 0 of a data frame, or in cycle G + 5 of the previous grant when a frame is already waiting. A payload buffer is free again once its frame has been granted, and the next frame but one needs it at its beat 0. If every grant comes as late as the store's write deadline allows (below), frame n of a back-to-back run is granted 10 + n cycles after its beat 0. Two buffers therefore hold a run of nine frames at 8-cycle spacing, and in general the beat 0s of any k + 1 consecutive frames must span at least 9k - 8 cycles. At the average of one block in 10.3 cycles the wait falls back to 10 cycles after a run. The link receive testbench checks runs of one to nine frames with every grant this late, and a long stretch at the average rate. A bound of nine cycles counted from each request alone would allow one grant in 14 cycles, which no number of buffers can absorb at line rate.

Each taken hard-decoded flit gives, in one cycle and from registers:

* ``m_ls_valid`` with the link-state word (``PSN_LOW`` included) and ``m_ctl_valid`` with the control info slot (payload bits 512 to 1023) of a control flit, whatever its epoch, together with ``m_ctl_rec_valid`` (the four ``REC_VALID`` bits) and the records on ``m_ack_rec``, so that the restart exchange can match ``RESTART_ACK`` with the record of its own position,
* with ``rx_enable`` high and the flit's epoch equal to ``rx_epoch``: ``m_ack_valid`` for the record in its header (one position), or for every record with ``REC_VALID`` in a control flit; ``m_credit_valid`` for the header's credit VC, or both VCs from a control flit; ``m_rx_health_valid`` with ``RX_HEALTH``.

An ACK record (``TRO_REC_*``) carries the epoch, the base, the NAK bit, a 64-bit map of PSNs base + i and a 64-bit mask of the map bits the flit carried: eight bits at 8 * ``ACK_CHUNK`` for a header, all 64 for a control flit. Bits outside the mask are zero. The credit counts and records are passed as they arrived. The path manager qualifies credits (``credit_take`` and ``credit_load``) one cycle later, from registers, and the top delays the credits by one cycle and gates them on their way to the switch.

The top hands each path the records for its position from every enabled path of its bundle, and the windows of those paths by position. It takes that membership from registers of ``PATH_CFG``, so a change reaches the records and windows one cycle after it takes effect. This is harmless. ``BUNDLE`` and ``POSITION`` change only while the path is DOWN, a path that is DOWN or has just been enabled has neither a valid window nor ``rx_enable``, and a path whose ``ENABLE`` falls keeps both until the path manager takes it DOWN, no earlier than the registered membership changes, so the records and windows it still passes in that cycle are valid ones.

A block is pending from its escalate verdict until ``esc_drop_valid`` or a soft event names its arrival number. ``pending_count`` counts them, and a restart does not clear them. A soft event (``TRO_SOFT_*``) ends the pending block. With ``TRO_SOFT_DATA`` and ``TRO_SOFT_OK`` set, its epoch equal to ``rx_epoch`` and ``rx_enable`` high, it marks its PSN like a hard-decoded data flit.

``window`` (``TRO_WIN_*``) is the path's current receive record with the full map. ``TRO_WIN_VALID`` rises in the cycle after ``rx_enable`` does and falls in the cycle in which ``rx_enable`` falls or ``path_restart`` rises, so no flit built while the path is DOWN or STANDBY carries its record. Link transmit sends a position's record only while it is set. A PSN takes several cycles from arrival to the map (the store outcome, then a four-cycle fold), so the NAK bit is held while the base PSN's own mark is on that way. Otherwise a control flit's next PSN, or a soft event that ends the pending state, would raise the NAK for a PSN that has just been received. ``TRO_WIN_CHANGED`` is high for 16 cycles after the base, the NAK bit or the map last changed. ``stat_nak_sent`` pulses when the NAK bit rises.

Link transmit and the replay buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Link transmit takes a new flit (``s_desc``) or a replay (``s_replay_ref`` and ``s_replay_desc``) from the multipath scheduler with the usual stream rule, one at a time, a replay first when both are offered. It has three payload buffers, one for the frame on the line and two for the flits that follow, and takes a flit only while one is free. Its ``s_desc_ready`` is formed from its own registers and ``s_replay_valid`` alone, never from ``s_desc_valid`` or ``s_desc``, because the multipath scheduler offers a new flit only to a path whose ready is high. The multipath scheduler also offers a new flit only while ``room_new`` of the path is high. In the cycle it takes one it raises ``m_sent_valid``. The flit gets ``next_psn`` as its PSN, and a new flit gets data entry ``free_entry``. ``m_sent_ref`` is the replay's reference, or ``free_entry`` in the entry field for a new flit, whose path and generation the replay buffer fills in. Flits go out in the order they were taken, so PSNs reach the line in order. ``room_new``, ``room_replay``, ``next_psn`` and ``free_entry`` reflect every ``m_sent_valid`` and flush up to the previous cycle.

A new flit's payload is read from the flit store and copied into the replay RAM as its beats arrive (``m_copy_*``, beat 0 to 5 of the entry). A store read that has been granted runs to its end and its copy lands even when the path restarts, because the flit is already recorded. A replay's payload is read over the replay data bus: ``m_rbus_req`` with the reference is held until ``m_rbus_grant``, and then six beats follow in order with ``m_rbus_valid``, with gaps allowed. Link transmit starts a replay's frame only when all six beats are in, and a new flit's frame as soon as payload word 0 is in. A flit that is taken but not ready when a block boundary comes is preceded by a control flit.

``flush`` is the path's ``path_flush``. In that cycle link transmit takes nothing, and it drops every flit it holds except a data frame that has started, or starts in that cycle. A dropped flit is not sent. Its store read still runs to the end, with the words discarded and still copied into the replay RAM, because the store frees the slot of a taken flit only when it has been read. A replay read already requested runs to its grant and its words are discarded, and a queued one is dropped. New flits are taken again once these reads have ended. In every cycle link transmit gives the replay buffer ``flush_psn``, the PSN of its oldest flit that has not started by the end of the cycle, or ``next_psn`` when there is none. It is the PSN that a control flit starting then would name, and in a flush cycle the PSN of the first flit dropped. It depends on whether a data frame starts in that cycle, so it is formed late in the cycle, and the replay buffer registers it before use.

The replay buffer owns the path's data RAM. Copies are written in the cycle they arrive. A read for any path (``s_rd_*``) is granted with a one-cycle pulse, one at a time, and its six beats are returned in order in cycles in which no copy writes.

``m_entry_ack_*`` and ``m_entry_mark_*`` carry the ACK and the replay mark of a PSN entry whose data entry belongs to another path, one each a cycle, to the path named in the reference. The owner frees an entry on an ACK event, and marks it on a mark event, only when the generation matches and, for a mark, when the entry is not already marked. An entry that is being read goes to no new flit until the read ends.

A marked entry raises ``m_replay_req`` with its reference and descriptor, held until ``m_replay_grant``. The grant comes in the cycle a link transmit takes the replay. The entry is then in flight again and is not requested until it is marked again. ``m_replay_req`` is low in the cycle after a grant and shows the next marked entry from the cycle after that, chosen in round robin from the entry of the last request (interface specification, Replay buffer). The entry of ``m_replay_ref`` stays at the last request while ``m_replay_req`` is low. A mark takes effect in the data entry two cycles after the mark event or the timer expiry that makes it, and four cycles after the ACK record or ``path_down`` that makes it, so with every request granted within two cycles a marked entry is requested within 10 cycles at 4 entries and within 94 at 32 (1 plus 3 for each other entry). ``m_free_valid`` pulses with the descriptor of every data entry freed by an ACK.

The free report port gives one report a cycle, lowest entry first. An entry that a new flit takes while its report still waits is reported in that cycle instead, because its descriptor is overwritten. A free by an ACK event is reported three cycles after the event, plus one cycle for each report given before it, so apart from those three cycles the port is never idle while a report waits. An entry is freed again only after a new flit has been sent in it and ACKed, which takes far longer than the wait, so a report waits behind each other entry at most once. At 32 entries a free is therefore reported within 34 cycles of its ACK event, and at 4 entries within 6. For example, when one ACK frees entries 3 to 12 together, entry 12 is reported in the tenth cycle of the run, 12 cycles after the event.

A ``path_flush`` also closes every open PSN entry of the path, without a mark, a timeout count or an event to another path, and drops the data-entry events still owed. The flush frees every data entry of the bundle's paths, so nothing is left for those PSN entries to free or mark. If they stayed open, a data entry could be freed and reused until its 2-bit generation wrapped while such an entry was still open, and that entry's late ACK would free a live flit. The ACK records that arrive in the flush cycle are dropped too, because they were checked against the old window and could close an entry whose PSN is given again after the flush.

The path then goes on from ``flush_psn``, and ``next_psn`` and ``PSN_LOW`` both show it from the cycle after the flush, so every frame that starts after the flush shows ``PSN_LOW`` equal to its next PSN. The flits that link transmit drops were never on the line, so their PSNs are given again, and a control flit that named the first of them still names the PSN of the path's next data flit. For example, while flit 71 waits for its payload, a control flit shows next PSN 71. A flush then drops flit 71, and the next flit taken gets PSN 71. The partner's receive window moves past the closed PSNs as it does after a replay on another path. A flit taken in the flush cycle keeps its PSN entry, and ``flush_psn`` is then ``next_psn``.

``PSN_LOW`` never passes ``flush_psn``, so it never moves back at a flush. A timeout or path down closes the entries of the flits that link transmit holds as well, but the PSN_LOW search keeps the slot of ``flush_psn`` as if it were open while link transmit holds a flit (``flush_psn`` differs from ``next_psn``). The search takes ``flush_psn`` registered, a cycle late, which leaves no gap, because a flit that link transmit holds first in cycle t was taken in cycle t - 1 and its entry is still open in cycle t. ``flush_psn`` is at most three behind ``next_psn``, because link transmit holds at most three flits, so the slot is never that of ``next_psn``. A flush or restart drops the held flits, and the slot is not kept past either. For example, flits 80 to 82 are on the line and flit 83 waits for its payload when the replay timer expires. Entries 80 to 83 close and their data entries are marked, and ``PSN_LOW`` moves to 83, not 84, until flit 83 starts or a flush drops it.

``room_new`` is high when a data entry is free and at least two PSN entries are free. A data entry whose read for another path is granted in that cycle does not count as free. ``room_replay`` is high when a PSN entry is free. Both are formed late in the cycle, from ``next_psn``, so the multipath scheduler registers them (below). ``window_empty`` is high when no PSN entry is open, and ``entries_free`` when no data entry is in use.

Multipath scheduler and switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The switch hands one grant at a time (``DESC_BUNDLE`` is the output bundle, ``DESC_BSN`` the outgoing BSN). The multipath scheduler offers it to one path on ``m_desc_valid`` with the shared ``m_desc``, and replays on ``m_replay_valid`` with the shared reference and descriptor. The scheduler holds up to two grants per output bundle and shows the older one to a path only in a cycle in which that path can take it: the path is usable and has room, its ``s_desc_ready`` is high, no replay waits for it and its turn has come (below). Every new-flit offer is therefore taken in the cycle it is shown, and a link transmit whose payload buffers are full never keeps the shared bus from the other paths. When grants of several bundles can go, the bus takes them in round robin. For example, with both paths of bundle 0 full and path 2 of bundle 1 able to take a flit, bundle 1's grant goes to path 2 in that cycle while bundle 0's grant waits in its holding register. ``s_replay_grant`` pulses for the replay buffer whose request a link transmit took. The room of every path is registered in the scheduler. A path has room in cycle t when ``room_new`` was high in cycle t - 1 and the path took neither a new flit nor a replay in cycle t - 1, and room for a replay likewise with ``room_replay``. The registered room has not yet seen a take of the previous cycle, so the path sits out one cycle after each take. Nothing else takes a PSN entry or a data entry. A path in restart or down is not usable, which the scheduler sees without delay, and the replay buffer leaves a data entry whose read starts out of ``room_new`` for this reason, so a path never takes more than it has room for, and the PSN entry kept for replays stays free for them. A lone path loses no throughput by this, because link transmit takes at most one flit per block time in steady state.

``out_room`` is a register. It is high in cycle t when, in cycle t - 1, one of the bundle's usable paths had room and at most one of the bundle's two holding registers was full after that cycle's grant and offer. The switch may grant the bundle in cycle t, and the grant arrives in cycle t + 1. The switch never grants one bundle in two cycles in a row, because its own grant is still in its output buffer, so the grant of cycle t - 1 is already counted and every grant finds a free holding register. The bundle can still take a grant every other cycle, as before. The top passes ``out_room`` to the switch only while the output bundle runs (neither requesting nor answering), one cycle behind the path manager's ``bundle_running``, and never in the cycle of a ``bundle_init`` or ``bundle_flush`` pulse. No new flit is therefore granted for a bundle during its initialization exchange, and grants made before it are dropped from the holding registers by the pulse.

The path is picked by smooth weighted round robin over the path weights, which the scheduler registers, so a weight change applies one cycle late. The round is made of the bundle's usable paths with ``room_new``. Each of them gains its weight when the bundle's grant goes, and the picked path loses the round's total. A path of the round for which a replay waits cannot take the grant. Of the paths that can take the grant, the one with the highest score is picked, but a path whose score after the gain is negative is passed over while another path of the round has a score that is not, and the grant then waits for that path. The weights therefore bind when the heavy path is full for a moment: with weights 16 and 1 and both paths in the round, the light path takes about one grant in 17 however often the heavy path is busy. When no path of the round has a score that is not negative (the due path has just left the round), every path of the round may take the grant, so the bundle never stalls on its scores. A bundle shows no grant in a cycle in which one of its paths becomes usable or stops being usable. The round, the scores and the pick are therefore formed from the usable flags of the previous cycle, which equal the present ones whenever the bundle shows a grant, and a path that stops being usable is still kept from new flits in that cycle.

A replay request goes to the usable path of its bundle, other than the path of its current transmission, with the lowest rank. The rank is, from the most significant part: DEGRADED (``path_state``), the health figure (``path_health``) and the distance of the path's ``path_position`` from the first position after the one that took the bundle's last replay, counted upward modulo four. The scheduler registers ``path_health`` and registers the choice as well, so the figure used is two cycles old. Before the bundle's first replay position 0 comes first. For example, with paths at positions 0, 1 and 2 of equal health and the last replay taken at position 1, a replay whose current transmission went out at position 0 goes to position 2.

The switch keeps the downstream credit G per output bundle and VC. A credit of path p goes to the bundle of p. ``credit_valid`` merges the count as a wrap-aware maximum, and where ``credit_load`` of p is also high the count replaces G. The switch registers the inputs, merges the paths of each bundle in the next cycle and applies the result to G in the cycle after, so a credit takes effect three cycles after it arrives. A ``bundle_init`` drops the credits still in this pipeline along with G. ``free_valid`` events move the oldest unacknowledged BSN u of their bundle and VC.

Flit store
~~~~~~~~~~

``bundle_init`` of bundle b pulses when this end initializes b: the reorder windows and credits of input b are zeroed and their slots freed, the idle limits of its shared credits go back to 16 and their counts of stored flits to zero, and flits waiting for output b are discarded, counted with ``ev_init_discard``. ``bundle_flush`` of b pulses at b's bundle timeout: flits waiting for output b are discarded, counted with ``ev_timeout_discard``, and ``bundle_init`` of b follows in the next cycle. The switch drops its queues for output b on either pulse, and grants for b that the multipath scheduler has not yet handed to a path, and zeroes its outgoing BSNs and credits for b on ``bundle_init``. The multipath scheduler takes the OR of the two pulses on its ``bundle_init`` and drops the grants for b it holds. A grant that the switch or the multipath scheduler drops this way may be withdrawn against the stream rule, and so may the store's release during its hold (below). ``bundle_usable`` of b is high when b has an enabled path.

The store zeroes the credits of input b at the table's pulse for b's initialization, not at ``bundle_init`` itself. The pulse comes at least one cycle after the input, and later while pulses of other bundles go first. ``credit_cleared`` of b is high in the cycle of that pulse, and ``credit_count`` shows b's zeroed counts from the next cycle. Link transmit builds a control flit from ``ctl_info`` and the counts of one cycle, and the partner loads its credit maximum G from the flit with ``INIT_ACK``. The path manager therefore sets ``INIT_ACK`` for b's paths only from the third cycle after the first ``credit_cleared`` of b that follows b's last ``bundle_init``, and clears it in the second cycle after answering ends. A ``credit_cleared`` in the cycle of ``bundle_init``, or of the ``bundle_flush`` before it, belongs to an earlier initialization and is ignored. At a timeout ``INIT_ACK`` is already low in the ``bundle_flush`` cycle and stays low until the zeroing that follows. For example, with ``bundle_init`` of bundle 0 in cycle 100 and no other pulse pending, ``credit_cleared`` comes in cycle 101 or 102, the counts read zero from 102 or 103, and control flits carry ``INIT_ACK`` from 104 or 105. The top's checker asserts that ``INIT_ACK`` reaches link transmit only with counts taken after the zeroing.

``taken_valid`` pulses with ``taken_slot`` in the cycle a link transmit takes a new flit from the multipath scheduler, and the store marks the slot taken in its table one cycle later. A pulse for output b discards only the released slots of b that are not taken. A taken slot is freed by its read, because the link transmit reads every new flit it has taken. The multipath scheduler hands out nothing for b in the cycle of b's pulse input, so every take for b is marked before the table's pulse, which comes at least one cycle after the input. The store also holds its release to the switch from the input cycle to the table's pulse. The switch drops its queues in the input cycle, so a release in between would leave a slot queued that the table then frees.

The release waits in a register until the switch takes it, and its slot stays held in the table until then. The hold gates both ``m_rel_valid`` and the store's view of ``m_rel_ready``, so a release already on offer disappears from the port for the held cycles, an exception to the stream rule, and no handshake can happen in them. The gate is an OR of the pulse inputs and two flops in front of one AND, which keeps the path from ``bundle_init`` and ``bundle_flush`` to ``m_rel_valid`` short. At the table's pulse a waiting release is treated like the held flits of its input bundle. An initialization of that input discards it and counts it with ``ev_init_discard`` of the input. Any other pulse, including a timeout or initialization of its output bundle, leaves it waiting, and it is offered again after the hold. For example, with ready low, BSN 3 of bundle 0 VC 0 on offer to output 0 and BSN 4 to 7 held behind it, ``bundle_init`` of bundle 0 takes the offer off the port, and the table's pulse frees all five slots and counts them with bundle 0's initialization discards. A timeout of bundle 0 in that state counts nothing for the offer, and the initialization that follows it discards the offer.

We discard a waiting release with its input rather than its output for two reasons. Its slot is still held, so the input's initialization frees it with the same table rule as the rest of the window, and a pulse for its output never frees a slot that the switch will be handed later. A release for output b that reaches the switch after b's pulse is a new flit for the emptied queues, like one released a cycle later.

The reorder can release a commit in the cycle it is classified, so its release choice is combinational from the commit register. A flit with no usable route is discarded by that choice, and its table entry turns free one cycle later. A release turns the entry released one cycle after the handshake on ``m_rel``. A discard and a handshake can fall in the same cycle, so each has its own mark register. This keeps the decode of the slot to all 512 entries off the path from the commit. In the cycle between, the free-slot search, the take mark, the read start and the orphan count see the new state through a bypass (``slot_state``). A pulse reads the table without the bypass, which is safe because the release hold keeps every pulse out of a cycle with a pending mark. The reorder clears the window entry that a step leaves one cycle late for the same reason, and reads it as empty until then.

Soft decoding
~~~~~~~~~~~~~

The escalation queue writes the copies of all paths through one write port, a word a cycle. ``s_esc_ready`` is high only for the path that owns the port, and a copy owns it from its first word to its last word or its abort, also in cycles in which the path has no word to offer. The port then goes to the open copy that was granted first, and copies granted in one cycle take it in the round-robin order of their requests. A copy granted in cycle G while the port is free owns it from G + 2, and a copy that waits owns it from the cycle after the last word or abort of the copy before. For example, three paths granted in one cycle copy their blocks one after another, so the first copies finish within their hold time and only the last may be abandoned.

The queue loads a decoder with eight hold words in beat order (``m_load_valid`` of that decoder, shared beat, data and tag). The tag is ``{path, escalation tag}``. The decoder returns eight frame beats with the tag, ``m_out_ok`` and the number of half-iterations it ran. The soft flit check sends one event per result to the path named in the tag, after the store's outcome of a data flit. ``TRO_SOFT_DATA`` is set for a data flit that passed the CRC, was kept and was not beyond credit, and ``TRO_SOFT_OK`` for a decode that succeeded.

The soft flit check takes a decoder's beat in the cycle in which ``m_out_valid`` and ``m_out_ready`` are both high, and registers it before the CRC and the payload buffer see it. ``m_out_ready`` depends only on the decoders' valids and the check's own registers (the decoder whose frame is open, and whether a result entry is free), and no decoder output reaches the CRC or the buffer in the cycle it is taken. Once beat 0 of a decoder is taken, the check is ready for that decoder alone until its beat 7. The store request of a result, or the event of a result that is not stored, comes five cycles after its beat 7 is taken at the earliest, and later when the result waits behind the one before it.

The soft flit check keeps a data flit only if the bundle of its path runs, with no initialization or timeout, from the check's slot request to the cycle in which the store takes its commit. It registers ``bundle_running``, so it sees the bundle state one cycle late, and it also watches ``bundle_init`` and ``bundle_flush`` of the bundle in every one of those cycles. The path manager's same-cycle exception for the flit that ends answering does not matter here, because a soft-decoded flit never ends answering. A data flit whose bundle is not running when it reaches the head of the check is not written to the store. A flit whose bundle stops running, or sees an initialization or timeout pulse, after its request is written and committed with ``keep`` low, so the store frees its slot and returns no credit for it. Its BSN belongs to the bundle's previous numbering, and storing it would corrupt the fresh reorder window. ``keep`` can therefore fall while the commit waits for the store, an exception to the stream rule. The store takes it in the cycle it accepts the commit, and the check shows that value in the ``m_commit_done`` cycle. Either way the check pulses ``stat_discard`` for the path with the event, and the top counts it with the initialization discards of the bundle. The event has ``TRO_SOFT_DATA`` clear, so the PSN stays open and the sender replays the flit. Link receive marks a hard-decoded flit that it holds back for the same reason. The two differ on purpose: a soft result can arrive after the partner has finished the initialization, and only a hard-decoded flit can end answering, so a soft-decoded data flit dropped while this end still answers may be a live flit that must be sent again.

Write and read ports of the flit store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A writer raises ``m_wr_req`` and waits for ``m_wr_grant``, a one-cycle pulse that comes with the slot on the shared ``s_wr_slot``. The store grants one writer a cycle. The writer then drives payload word k with ``m_wr_valid`` in cycle G + 1 + k, where G is the grant cycle, so the six words go to banks 0 to 5 on consecutive cycles. The grant never comes in the first cycle of a request, and a writer raises its next request no earlier than cycle G + 5, while word 4 is on the bus. One writer's grants are therefore at least six cycles apart, and a stream can follow the previous one without a gap. Link receive raises its next request in cycle G + 5 when a frame is waiting, so with no other writer its frames follow each other every six cycles. The soft flit check raises its next request only after its last word. When the flit check has finished it raises ``m_commit_valid`` with ``keep`` low to free the slot, or high with the bundle, VC, BSN and destination, and holds it until ``m_commit_done``. The store takes one commit a cycle and gives its outcome (stored, duplicate, beyond credit or old duplicate) on the shared outcome bus with ``m_commit_done``. A commit may come before the last word is written.

The store serves the writers earliest deadline first. A request raised by cycle G + 7 of the writer's previous grant G is due in G + 9, and any other request nine cycles after the cycle it is raised, so a writer that asks again at G + 5 gets one grant in nine cycles however the other writers ask. Each writer carries the cycle its deadline counts from, and an age matrix of the nine writers orders them by it. A grant puts its writer behind every other, and so does a request raised after G + 7, and requests of that kind raised in the same cycle are ordered by writer number. The deadline holds in every cycle in which the store has a free slot ready, which the slot per writer that the credits never lend out is there to give. A round robin would not keep it. A writer granted in G that asks again in G + 7, together with eight writers asking for the first time, would be granted in G + 16 after them, and a writer that is passed over while it is not asking can wait ten cycles from its last grant even when it asks again at G + 5.

A reader raises ``m_rd_req`` with the slot and holds it until ``m_rd_grant``, a one-cycle pulse. Payload word k then arrives with ``m_rd_valid`` in cycle G + 2 + k on the reader's own data bus, with no backpressure. The slot is freed and its credit returned once the read ends.

Payload word k of a slot holds frame bits 64 + 512k upward, so link receive can emit word k with frame beat k + 1 and write while the final decoder pass is still running.

Status for the registers
~~~~~~~~~~~~~~~~~~~~~~~~

The units below hand the register block their status from registers, or from a few gates on registers. The register block samples a status word in the first access cycle of a read, so a value that is one cycle behind its event is still within the rule the specification gives for status reads. ``tro_path`` passes the slice's ports up under the same names, and ``tro_top`` joins them to ``tro_csr``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Meaning and timing
   * - ``tro_rx_adapter``
     - ``deskew_error``, ``lock_lost``
     - One-cycle pulses, counted in ``RX_CNT`` as ``DESKEW_ERROR`` and ``LOCK_LOSS``.
   * - ``tro_esc_queue``
     - ``occupancy``
     - Entries that hold a block, 0 to 4, from the cycle after the copy's grant to the cycle of the last load beat.
   * - ``tro_esc_queue``
     - ``stat_refuse_count``
     - Requests refused in the previous cycle, 0 to 8, counted in ``ESC_REFUSED``.
   * - ``tro_soft_decoder``
     - ``status_busy``
     - High from the cycle of load beat 0 to the cycle of the last unload beat. ``busy``, which gates the decoder's clock, rises a cycle later.
   * - ``tro_soft_decoder``
     - ``m_out_half_iterations``
     - Half-iterations of the last block finished, held until the next one finishes. A block whose syndromes are all zero on arrival shows 0.
   * - ``tro_link_rx``
     - ``pending_count``
     - Blocks of the path in the escalation queue or a soft decoder, saturating at 7.
   * - ``tro_switch_sched``
     - ``flow_backlog``
     - Flits released to output bundle b and VC v and not yet granted, in field 2b + v. It rises the cycle after the release, falls the cycle after the grant and is zeroed with the bundle's queues.
   * - ``tro_replay_buffer``
     - ``stat_data_used``, ``stat_psn_open``
     - Data entries in use and open PSN entries (``stat_open`` of ``tro_rb_window``), each one cycle behind the entry bits.

Register block
~~~~~~~~~~~~~~

``tro_csr`` joins the modules below. The front end captures a transfer at the edge that ends its setup phase, with the address already decoded into one select per register group. In the first access cycle every group answers from registers (``read_mapped``, ``read_value`` and ``write_refused``), and the front end registers the answer. In the second it drives ``PREADY`` with ``PRDATA`` and ``PSLVERR``, and ``commit`` writes an accepted value at the edge that ends it. A counter write is decoded in the first access cycle and registered, so the counter adds the step of the second cycle to the written value.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``tro_csr_apb``
     - APB front end: transfer start, group decode, the wait state, the response and ``commit``.
   * - ``tro_csr_config``
     - Path placement, leader ends, route table, reservations and the health and power settings with their refusal rules, and every ``cfg_*`` output.
   * - ``tro_csr_counters``
     - Path, bundle and receive adapter counters, ``ESC_REFUSED``, and the interrupt registers with ``irq``.
   * - ``tro_csr_counter_block``
     - One block of counter words (the path, bundle or receive adapter counters), with its write decode, holes and read select.
   * - ``tro_csr_counter``
     - One saturating 32-bit counter.
   * - ``tro_csr_read``
     - Identification and status words, and the read multiplexer that merges them with the answers of the other two groups.

The group numbers, word bases and spans of the map are in ``rtl/tro_csr_map.vh``.

Common cells
~~~~~~~~~~~~

The common cells below are built and tested on their own as well as inside the units.

``tro_fifo`` shows its head word while ``m_valid`` is high. ``s_ready`` is low whenever it is full, whatever ``m_ready`` is. In a cycle with ``clear`` high, as in reset, ``s_ready`` and ``m_valid`` are low, so nothing moves, and it is empty from the next cycle.

``tro_crc32_step`` advances zlib's reflected CRC-32 register (polynomial 0xEDB88320) over ``DATA_W`` data bits, least significant bit first, with no inversion.
