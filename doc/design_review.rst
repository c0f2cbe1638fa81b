Troilite-LL design review
=========================

The architecture was reviewed before design work began, by reviewers who had
no part in it and saw only the requirements and the plan. They worked
concrete cases through it, recomputed its budgets and reported the faults
they could show. Each fault below was fixed in the plan before any RTL was
written. A second review of the fixed plan found six more cases (SR-1 to
SR-6), which the interface specification settles. Cases found later, while
the RTL was built and tested, are listed last (LF-1 on). A review of a
later change also gives, in one row per change, the cases it worked that
held.

"Protocol model (messages)" names the two Murphi models of the messages
between the two ends, one on loss, replay, wrap, late soft results and
initialization, the other on park, drain, wake, restart and path moves.
"Protocol model (replay pipeline)" is the cycle-by-cycle model of the replay
buffer, and the restart exchange model covers one path's restart requests
and answers. All four run in ``make model`` and hit a cover for each case
they are named against. A bench name means a test of ``make test`` covers the case, and
"not covered yet" marks a case that no test or model covers today.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 36 14 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two NAK records for one PSN arrive in the same cycle, or a NAK meets
       the timer expiry. The flit is replayed twice. The first replay's ACK
       frees its data entry, a new flit reuses it, and the second replay's
       ACK frees it again, so the new flit is lost or another flit's payload
       goes out under a good CRC.
     - Data loss or corruption, hang
     - Generation count in every data entry, copied into the PSN entries
       that point at it. ACK, NAK and timeout act on data only with a
       matching generation. All events of one path in one cycle merge into
       one update.
     - protocol model (replay pipeline), protocol model (messages),
       ``replay_buffer`` bench (duplicate NAK records in one cycle, a NAK
       next to the timer expiry, generation reuse; directed in seeds 4 and 5)
   * - DR-2
     - A one-path bundle loses a flit, or its only alternate path is down.
       There is no other path to replay on and the bundle stops. When the
       last usable path restarts, the only record of which entries still
       need sending is cleared.
     - Hang, data loss
     - Replay on the original path when it is the only usable one. Replay
       marks live in the data entries and survive a restart. Parked paths
       wake when the last usable path fails. The bundle timeout runs only
       while no path is usable or waking.
     - protocol model (messages), ``top_link`` seed 5 (a one-path bundle
       with losses, a two-path bundle whose alternate is down), seed 46 (the
       only alternate parked) and seed 47 (the last usable path lost while
       others are parked), ``replay_buffer`` seed 6 (marks across a restart)
   * - DR-3
     - At low load each end drains a different path. Parking needs both
       sides, so nothing parks and both paths stay drained and powered.
     - Missed low-load target, stuck state
     - One leader end per bundle chooses the path. The follower agrees or
       stays up. An unagreed drain returns to ACTIVE after its limit.
     - protocol model (messages), ``top_link`` seeds 43 (both ends at low
       load) and 44 (the two ends' figures favour different paths)
   * - DR-4
     - A park and drained word goes through a soft decoder and arrives after
       the partner has already cancelled. Both sides look parked and the
       path powers down under traffic. Skew between paths does the same.
     - Path stuck, wake on demand fails
     - Change counter in the link-state word, words applied only when
       newer, park only on words newer than the local drained state,
       wrap-aware maximum for every cumulative field.
     - protocol model (messages)
   * - DR-5
     - The last data flit on a path fails its CRC and only control flits
       follow. No later PSN arrives, so the loss waits for the replay timer
       and counts against the path's health.
     - Latency tail, false health penalty
     - A control flit's next PSN beyond the base also confirms the gap, with
       the same hold-back while a block of the path is in soft decoding.
     - protocol model (messages), ``top_link`` seed 7 (tail loss)
   * - DR-6
     - A delivered flit's ACK is lost, the head moves on and the path goes
       down. The replay arrives 30 BSNs behind the head, and the plan called
       it both a duplicate and beyond credit, giving an endless replay loop
       or silent loss.
     - Livelock or data loss
     - Classification by d = (BSN - head) mod 1024 into window, beyond
       credit and old duplicate. The sender stays under 512 BSNs ahead of
       its oldest unacknowledged flit.
     - protocol model (messages), ``top_link`` seed 8 (replays of flits
       already delivered after their path went down), ``flit_store`` bench
       (distances 255, 256, 511 and 512 from the head)
   * - DR-7
     - One end is reset alone in mid-traffic and restarts its BSNs at zero.
       The partner reads its new flits as old duplicates and drops them, and
       the credit counts no longer agree.
     - Data loss, credit overrun or deadlock
     - Bundle initialization exchange after reset, zeroing BSNs, credits and
       reorder windows and discarding held flits. The restart exchange sets
       the epoch explicitly.
     - protocol model (messages), ``top_link`` seed 10 (this block reset
       alone under traffic)
   * - DR-8
     - A path is moved to another bundle while down. Numbering paths by index
       renumbers the running paths, so ACK records land on the wrong path,
       and a late soft result lands in the new bundle.
     - Data corruption and loss
     - Fixed bundle position per path, changed only while the path is down
       with no block in soft decoding. The restart exchange checks bundle
       and position.
     - protocol model (messages), ``top_link`` seed 11 (position change
       refused while up and taken while down, mismatch and repair)
   * - DR-9
     - Control flits on every idle block time make a lone data flit wait up
       to 11 cycles, which puts the fast path at 53 cycles.
     - Missed latency target
     - Slot write streamed during the final pass, commit on CRC, cut-through
       transmit. Pipeline of 37 cycles plus up to 11 behind a control flit.
     - ``top_link`` seed 3 (lone flits arriving at every beat of the output's
       block and at its marker)
   * - DR-10
     - The round trip plus the soft-decode hold needs 39 to 93 PSNs, against
       a 32-entry window, so every escalation stalls its path.
     - Replay sizing requirement missed
     - 32 data entries with a 64-entry PSN window, whole-window maps, and a
       replay timer above the round trip plus the longest hold.
     - ``top_link`` seeds 22 and 25 hold blocks in soft decoding while the
       path's later PSNs flow; no test measures stalls at full line load
   * - DR-11
     - Soft results were to enter a path's link receive, which never has an
       8-cycle gap at line rate. The decoder holds its block for ever and the
       path's NAKs stay held back.
     - Hang of the soft path, false path down
     - A second flit check on the soft decoders' output writes the flit store
       directly and gives link receive a one-cycle event.
     - ``top_link`` seeds 20 to 27 (soft results written by the soft flit
       check, with the line running)
   * - DR-12
     - With one store group full every write starts in the other, so the
       ninth writer waits nine cycles, not four. A one-frame buffer in link
       receive overflows and a flit already acknowledged is lost.
     - Data loss
     - Wait bound of nine cycles, two frames of buffering, and a PSN marked
       received only after the store has taken or discarded the flit.
     - ``flit_store`` bench (one group held full, nine-cycle wait measured),
       ``top_link`` seed 9 (store filling under backpressure)
   * - DR-13
     - In a burst the soft hold slot of an escalated block is overwritten
       before the copy into the escalation queue finishes.
     - Minor, corrupt soft decode caught by the CRC
     - A copy that cannot finish in time is abandoned and counted as an
       overflow, which is NAKed.
     - ``hard_decoder`` bench (hold slot overwritten during a copy and
       before an answer), ``esc_queue`` bench (copies of escalations that
       arrive in one cycle), ``top_link`` seed 21 (refused and abandoned
       copies NAKed and replayed)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 36 14 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A soft-decoded flit carries an ACK record, credits and a link-state
       word up to about 1,100 cycles old. They win the wrap-aware maximum
       over newer values and move the sender's state backwards.
     - Data loss, stuck park state
     - Only the payload of a soft-decoded data flit is used, and its PSN
       when its epoch is current. A soft-decoded control flit is discarded.
     - protocol model (messages)
   * - SR-2
     - A path drains and parks while its replay buffer holds the only copy of
       a flit that is being replayed on another path. The slice is
       clock-gated and the replay reads a dead RAM.
     - Data loss or hang
     - A path is drained only when its PSN window is empty and none of its
       data entries is in use.
     - protocol model (messages)
   * - SR-3
     - One end is reset alone. Its link-state counter restarts at zero, so
       the partner ignores its restart and initialization words as old.
     - Hang of the restart and initialization
     - Words with the restart flag for the carrying path, or with the
       initialization flag, are applied whatever their counter, and their
       counter becomes the newest.
     - protocol model (messages)
   * - SR-4
     - A path goes idle between blocks. With one valid bit for all four
       lanes, the receiver cannot tell lane skew across the idle gap.
     - Corrupt blocks, lock loss
     - Every powered path sends blocks back to back, with control flits as
       fill, so the transmit valid drops only while the path is down or
       parked.
     - ``datapath_loop`` bench on the receive side (skewed lanes on
       continuous traffic); ``top_link`` (every test checks that
       ``m_tx_valid`` stays high from the first marker)
   * - SR-5
     - One direction of a path is noisy. Only the receiving end sees it, and
       that end does not send into the noisy direction, so the sending end
       keeps loading it at full weight.
     - Missed bad-path target
     - Receive health bits in every header. The sender weights a path down
       when its own figure or the partner's report says so.
     - not covered yet: the partner model sends no receive health
   * - SR-6
     - A block waits to enter the escalation queue, and meanwhile a later PSN
       arrives and the path NAKs the block. Its replay and a late soft result
       then race, or a late result carries a future PSN after a restart.
     - Duplicate replay, wrong window update
     - The block is pending from its failed residual check until its result
       or the end of its escalation, with NAKs held back. A path leaves DOWN
       only with no pending block.
     - protocol model (messages)

Later findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 7 36 14 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LF-1
     - An end's path goes DOWN while the partner still answers its request
       (the partner is WAKING, or up while its view shows ``RESTART``). The
       end comes back with the other epoch and, once it has lock, takes the
       old ``RESTART_ACK`` as the answer to its new request and stops
       requesting, while the partner holds the old epoch. The partner must
       outlive the end's hold-off, power-up and lock (two markers, at least
       1,025 cycles) without receive silence, so the window exists only
       while ``RESTART_HOLDOFF`` plus power-up plus 1,025 is below
       ``SILENCE_LIMIT`` plus two flights. A hold-off of 260 with a limit of
       1,023 and 240-cycle flights leaves about 200 cycles, and the defaults
       none. Inside it the partner either goes DOWN by silence or has
       already taken the new epoch from an earlier request flit, so no flit
       is lost, duplicated or taken in an old epoch. The exchange fails,
       though, and the path waits for receive silence at the end, or comes
       up at one end only until ``DOWN_TIMEOUTS`` or the partner's
       ``WAKE_TIMEOUT`` ends it.
     - Restart hang until a timeout
     - ``RESTART_ACK`` counts only in a control flit whose record for the
       path's position is present and carries the new transmit epoch. An
       answer two restarts old would match again, but the partner would
       have to stay up with no good block over two hold-offs and a lock,
       which is longer than ``SILENCE_LIMIT`` plus two flights.
     - ``top_link`` seed 96, which failed on the RTL before the fix (the
       block took 47 old answers and the bundle was not up 12,000 cycles
       later), the path manager checker, and the restart exchange model,
       whose copy with the old rule breaks its epoch invariant
   * - LF-2
     - An end has the partner's answer and waits for a word with
       ``RESTART`` clear, and the partner goes DOWN and starts a new
       exchange. The end takes the new request but has stopped requesting
       itself, so the partner never accepts its epoch and stays WAKING. The
       end finishes once the partner has its answer, and its data on the
       path is never acknowledged. Found by the restart exchange model. At
       full size the end hears the partner's new stream only if its held
       lock lines up with it, because the partner's old stream stopped at an
       arbitrary beat. The partner model keeps its stream across a DOWN, so
       in the bench the end always hears it.
     - Restart hang until ``WAKE_TIMEOUT``
     - A request of the other epoch after an accept means that the partner
       restarted, so the end forgets the answer it has seen and requests
       again, unless the same flit carries a new answer.
     - ``top_link`` seed 97, which failed on the RTL with only the LF-1 fix
       (the bundle was not up 12,000 cycles after the partner's restart),
       and the restart exchange model, whose copy without the rule breaks
       its liveness property
   * - LF-3
     - The partner restarts twice while the end waits for its ``RESTART``
       clear, and the end hears nothing of the middle exchange. With
       240-cycle flights, ``RESTART_HOLDOFF`` at 260, ``SILENCE_LIMIT`` at
       1,023 and a PHY power-up of 20 cycles: end A takes B's answer at
       cycle 0 and keeps ``RESTART_ACK`` with record epoch 1 for B's request,
       which B has not yet seen answered. B loses lock at 100, wakes at 360
       and is powered at 380 with epoch 0. Its ``ENABLE`` is cleared and set
       again at 384, before its first block is out. B wakes again at 645, is
       powered at 665 with epoch 1, and its first request reaches A at 913.
       A's last good block from B arrived at 340, so 573 cycles of silence
       have not taken A DOWN. The request carries the epoch that A accepted,
       so step 2 does not ask again, and A sends no ``RESTART_REQ``. B locks
       at 1,690 at the earliest and takes A's ``RESTART_ACK`` with record
       epoch 1 as its answer, but it never gets a request to accept. B
       clears ``RESTART``, A finishes at about 1,950, and B stays WAKING
       with no receive epoch. As in LF-2, A hears the new stream only if its
       held lock lines up with it. The middle exchange must end before B
       locks (``ENABLE`` cleared, a ``WAKE_TIMEOUT`` below the lock time, or
       a rise timeout of the power handshake if the epoch turns before
       power), and twice ``RESTART_HOLDOFF`` plus the power-ups must stay
       below ``SILENCE_LIMIT``, so the defaults (1,024 and 512) cannot
       reach it. LF-1's argument for an answer two restarts old, and the
       restart exchange model's guard, assume that the middle exchange
       includes a lock.
     - Restart hang until ``DOWN_TIMEOUTS`` at the end or ``WAKE_TIMEOUT``
       at the partner
     - Proposed, not applied: a timing rule that ``RESTART_HOLDOFF`` is at
       least ``SILENCE_LIMIT``, which by the same count also keeps LF-1 and
       LF-2 out of reach. The other way is that an end keeps
       ``RESTART_REQ`` set until it finishes, so that a partner back from
       any number of DOWNs finds a request. Either way the model's guard
       drops "and a lock".
     - ``top_link`` seed 99, at the row's settings, with a mute of the line
       into the block in place of the partner's hold-offs, power-ups and
       flights. The block finishes while the partner waits for a request,
       ``DOWN_TIMEOUTS`` at the block ends the stall within its bound, and
       no flit is lost or duplicated. The partner model has no
       ``WAKE_TIMEOUT`` and keeps its stream across a DOWN, so the other
       ending and the held lock are not shown. The restart exchange model's
       guard still leaves the case out.
   * - LF-4
     - The rule for a missing record in "Control flits" leaves out STANDBY.
       In a bundle with paths at positions 0 and 1 and position 1 parked at
       both ends, the control flits on path 0 carry position 1's record.
       Path 1 at the receiver accepted the partner's request in the
       exchange before it parked and is not DOWN, so the interface
       specification gives ``REC_VALID`` one with that epoch. The unit
       interfaces drop the record when ``rx_enable`` falls with STANDBY.
       The same text gives a path that wakes from STANDBY its old epoch
       until it accepts again. A reference model written from the interface
       specification disagrees with the block on every control flit while a
       path is parked.
     - Specification contradiction. No protocol effect, because the
       partner's parked slice is clock-gated and ``RESTART_ACK`` stays clear
       until the new accept.
     - Applied in the interface specification (Control flits): a position
       whose path at the receiver is DOWN or STANDBY, or has not accepted
       the partner's request since it last left DOWN or STANDBY, has
       ``REC_VALID`` zero and the rest of its record zero.
     - ``top_link`` seed 111 (a path parked at both ends for 3,000 cycles
       and woken), and the partner model's check of every control flit on
       every top seed
   * - LF-5
     - Cases worked on the record rule for ``RESTART_ACK`` and the second
       request of step 2 that held. Both ends DOWN in the same cycle: each
       was up with ``RESTART_ACK`` clear, and ``RESTART_HOLDOFF`` exceeds the
       flight, so no answer is on the line when either wakes. Lost answers
       and a lost word with ``RESTART`` clear: the requester keeps asking
       and the partner sends back to back, so a later flit serves. A flit
       with a request of the other epoch and ``RESTART_ACK`` without its
       record can only come from a partner that took the end's request in
       its new exchange, so the end is still requesting and nothing
       toggles. The second request sets ``RESTART`` again, which the
       16-cycle word hold can delay, so up to two control flits carry
       ``RESTART_REQ`` with ``RESTART`` clear. The restarted partner cannot
       hear them, because it locks two markers (1,025 cycles) after its
       power-up, while the end asks again a block and a flight after that
       power-up and shows ``RESTART`` at most 16 cycles later, at least 760
       cycles before the lock with 240-cycle flights. A partner that
       restarts twice while the end hears each new request gets a second
       request each time. An answer two restarts old that meets a partner still
       WAKING and still requesting is harmless, because the partner's
       receive epoch really is that epoch with base 0. A restart during a
       bundle initialization: ``INIT_REQ`` and ``INIT_ACK`` are read
       whatever the epoch, and the record of a WAKING path, which now
       travels on the other paths of the bundle, carries base 0. The
       partner's replay buffer applies it without acknowledging anything,
       since the window is empty, and it does not end a run of timeouts.
       The figures of the example in "Restart exchange" (1,280, 2,305,
       2,263 and 2,065) agree.
     - None found
     - None needed
     - partly: the restart exchange model has lost flits and a DOWN of
       either end, and ``top_link`` seeds 95 to 97 run single restarts of
       the partner. The word hold, the records on other paths and the
       restart during initialization are not covered yet.
   * - LF-6
     - Cases worked on the release hold and the discard of a waiting
       release that held, with the table's pulse two cycles after its
       input as the gate's two flops give. An initialization of output o
       while a release of input i waits for o with ready low: o's pulse
       frees only released slots of o and the waiting slot is still held,
       so the release is offered again after the hold, takes a BSN of o's
       new numbering in the emptied queue, and its slot is freed once, by
       its read, which returns i's credit once. A timeout of bundle b at t
       and its initialization at t + 1 with a release from b to b waiting:
       the hold runs from t to t + 3, the flush pulse at t + 2 leaves the
       release, and the initialization pulse at t + 3 frees it and counts
       it once with b's initialization discards, returning no credit since
       b's credits are zeroed. Initializations of i and o in consecutive
       cycles, in either order: the holds overlap, the release is
       discarded once at i's pulse, and o's pulse finds its slot free or
       given to a writer, never released. A handshake in the cycle before
       an input: the gate is combinational in the input cycle, the release
       mark is pending only in that cycle, and the table's pulse reads no
       pending mark. For an input of o the switch drops the flit in the
       input cycle and the table frees and counts its released slot once.
       For an input of i the flit stays queued and is delivered with its
       old BSN, which is right because it was released in order and
       acknowledged before the initialization. This is the only way a flit
       of an old input BSN is delivered after its input's initialization.
       ``m_rel_valid`` falls without a handshake only in a cycle with some
       bundle's pulse input, so the switch's checker can key its exception
       on the pulse inputs. A hold lasts at most four cycles, and a bundle
       pulses again only after the 1,024-cycle guard, a new lock or another
       ``BUNDLE_TIMEOUT``, so the hold alone cannot keep a release waiting. A release still waits for as long as
       the switch holds ready low, as before the change.
     - None found
     - None needed
     - partly: ``release_input_cg`` of the ``flit_store`` bench crosses an
       initialization or timeout input with the start of a release, per
       bundle and VC. A waiting release meeting its output's pulse rather
       than its input's, a release from b to b across a timeout and a
       release waiting across two pulses have no bin of their own and are
       not covered yet.
   * - LF-7
     - A path's replay buffer offers its marked entries lowest number
       first. Entries 0 and 1 and entry 31 are marked, and each replay of 0
       or 1 is NAKed again, for example on a path whose noise keeps hitting
       it. The next offer is chosen in the cycle after a grant, before the
       new NAK has marked the entry again, so the offers alternate between
       0 and 1 and entry 31 waits for as long as that goes on. Its flit
       holds its bundle's reorder window and credits, so memory traffic of
       the bundle stalls behind it.
     - Unbounded replay wait, bundle stall
     - Offers go round robin from the entry of the last offer, so a marked
       entry waits for at most ``REPLAY_ENTRIES`` - 1 offers of other
       entries (interface specification, Replay buffer).
     - ``replay_buffer`` seed 8, which failed on the RTL before the fix
       (with 4 entries entry 3 was passed over by 4 offers and more), the
       checker's ``a_replay_fair`` in the replay buffer and top benches,
       and the offer proof
       (``tro_replay_buffer_fair``), which closes by PDR with the bound in
       offers and in cycles; ``top_link`` seeds 4, 5, 9, 10, 21, 93 and 94
       ran on the fixed RTL
   * - LF-8
     - The replay buffer proof checked that a marked flit is requested
       within 14 cycles at a depth of 11. From reset the earliest mark
       lands at cycle 6, so no run in the proof reached the bound, and the
       lowest-first offers of LF-7 passed it. Only waits of up to about 5
       of the 14 cycles were checked.
     - Proof close to vacuous
     - The wait is split in two. The mark lag (``a_mark_lag``: a mark
       the ports have made shows in the data entry within 3 cycles) is
       reached in full within the bounded task's depth of 11, and the offer
       proof shows without a depth that a marked entry is offered after at
       most 3 offers of other entries and within 10 cycles while every
       request is granted within 2 cycles. Its cover task reaches an offer
       at each bound exactly.
     - ``make formal`` (``tro_replay_buffer`` bounded,
       ``tro_replay_buffer_fair`` prove and cover); the 14-cycle property
       itself stays bounded at depth 11
   * - LF-9
     - The flit store served writers round robin, starting after the last
       writer granted. Writer 0 is granted in cycle G and asks again in
       G + 7, in the same cycle as the eight other writers, whose last
       grants lie far back. The round robin grants the other eight first
       and writer 0 in G + 16, where the unit interfaces promise G + 9.
       A writer can also be passed over while it is not asking: with
       writer 8 granted in G + 1 and writers 1 to 4 in the next four
       cycles, writer 0 asking again in G + 5 waits behind writers 5 to 8
       and is granted in G + 10. Link receive's two payload buffers are
       sized for one grant in nine cycles during a burst of blocks every 8
       cycles, so under this contention a frame can arrive with both
       buffers in use. Found by the new write deadline assertion of the
       flit store checker on the directed case of the ``flit_store`` bench
       (G + 16), and by reasoning for the G + 10 case. No top-level run
       has shown it.
     - Link receive overrun under write contention at line rate
     - Writers are served earliest deadline first (interface
       specification, Resource conflicts; unit interfaces, Write and read
       ports of the flit store). Each writer carries the cycle its
       deadline counts from, its last grant for a request raised by
       G + 7 and the request's own cycle otherwise, and an age matrix
       orders the writers by it.
     - ``flit_store`` bench, directed deadline case (failed with the round
       robin, writer 0 granted in G + 16), and ``a_wr_deadline`` of the
       checker on every bench and the top; ``a_write_deadline`` of the flit
       store proof, bounded at depth 14, in the store at three writers and
       in the write arbiter alone at nine, where a round robin fails at
       step 13
   * - LF-10
     - Full-size synthesis of the whole block (``make synth``, unit
       ``tro_top``) missed the clock by 52.9 ps in its timing report from
       the switch scheduler's queue count ``count_reg[21]`` into
       ``count_reg[10]``, and by 39.6, 31.3 and 16.3 ps on three more count
       bits. The path ran through the zero test of a count, the queue's and
       the output's eligibility, the output round robin, the grant and then a
       10-bit carry chain, because synthesis folded the grant into the
       count's adder as a carry input. An earlier run also had a path from a
       replay buffer's next PSN through the output room into the counts.
       Alone, the unit had 20 ps in the layout estimate and 44.6 ps in the
       timing report, the worst from ``out_room`` into a backlog register
       by way of the same kind of carry chain.
     - Timing failure at 533 MHz at full size
     - A queue count takes in its grant one cycle late, from a registered
       one-hot pop, so no grant reaches a count in its own cycle. The busy
       flag of a queue comes from registered empty and single flags of that
       count. Both backlogs take their grants the same way and their ports
       subtract the pending pop. The grant outcomes of the credit and
       512-BSN checks are formed by compares of the present differences
       against their edge values instead of a second subtraction. The
       output room, a register of the multipath scheduler since an earlier
       change, no longer reaches the counts. Alone the unit has 49 ps in
       the estimate and 147.4 ps in the report. The whole block has not
       been synthesized again.
     - ``top_link`` seeds 1 to 14, 93, 94 and 98 in the simulator with the
       switch checker, whose ``a_queue_state`` compares every count less its
       pending pop, and every busy flag, with the reference queues, and
       ``a_backlog`` the backlog ports; seeds 12 and 98 gave the same
       figures as before the change
   * - LF-11
     - The same whole-block run missed by 20.8 ps from the multipath
       scheduler's score ``score_reg[6]`` into a replay buffer's
       ``free_desc_reg``: the gain's carry chain and sign, the rule that a
       path that is not due waits for a due one, the bus choice and the
       offer into link transmit and on into the replay buffer. Alone, the
       unit had 15 ps in the estimate and 4.6 ps in the report, from a score
       into a score, with the score's gain, the path's usable flag and the
       round's total all on the way.
     - Timing failure at 533 MHz at full size
     - The due flag is a register, formed a cycle ahead from the next score
       and the weight of the next cycle. A bundle shows no grant in a cycle
       in which one of its paths becomes usable or stops being usable (unit
       interfaces, multipath scheduler), so the round, the total and the
       due rule come from registers. The bus order is a flat OR over the
       bundles ahead, and the offer data are put in bus order from
       registers and chosen by a short chain of selects. Alone the unit has
       55.6 ps in the timing report but 6 ps in the estimate, which
       synthesis spends on area (see Known issues). The replay
       buffer end of the path was not touched. The whole block has not been
       synthesized again.
     - ``top_link`` seeds 1 to 14, 93, 94 and 98 in the simulator with the
       multipath checker, whose ``a_due_ahead`` compares the due flags with
       the scores, ``a_due_first`` checks the due rule from the scores and
       the room, and ``a_desc_steady`` the new rule, and seeds 40 to 47 and
       95 to 97, whose paths change usable; seeds 12, 40, 43 and 98 gave
       the same figures as before the change
   * - LF-12
     - The sentence in "Credits and BSNs" that a partner with nothing to
       send on a VC holds at most 17 unused credits. Two four-path bundles
       at full load (``top_link`` seed 98) leave 38 to 48 a VC with the
       partner after the drain, because credits lent while the VC was busy
       are cumulative and never taken back, and the store goes on lending
       for up to two epochs after the last flit.
     - Specification error. A checker written from the specification fails,
       while the block behaves as its rules say and stays far inside the
       reorder window.
     - The interface specification derives the bound from the reservation,
       the shared-credit rule, the late count and the writers at the line
       rate, max(R, 27 + 18P) for a bundle of P paths (99 for four), busy
       or idle.
     - The partner model's check on every top seed, ``top_link`` seed 110
       (load moved between two four-path bundles and back, up to 47 unused
       credits a VC) and seed 98
   * - LF-13
     - The replay buffer offers marked entries lowest index first, so an
       entry with a high index waits as long as lower ones keep being marked
       again, which repeated losses on one path can do while the other
       paths carry the replays.
     - Replay delayed without a bound, found by reasoning. No loss or
       duplicate.
     - Round robin from the last offer (LF-7).
     - partly: ``top_link`` seed 112 checks every lost flit's replay wait
       against a bound derived from the specification, and passes on the
       RTL before the change with waits of at most 1,297 cycles. Its losses
       (bursts of six and 1,600-cycle blackouts on one path) mark entries
       more slowly than the other paths replay them, so it does not show
       the starvation itself.
   * - LF-14
     - The partner alone initializes a bundle while the block's paths are
       up (``top_link`` seed 81, the partner's ``INIT`` 39 cycles on its
       way). The block's first control flit with ``INIT_ACK`` carries the
       credit counts it had before it initialized (205 and 263), and the
       following ones the fresh counts (1, 2, 9, 17 and on). The partner
       loads G from the first, and the fresh counts are older in the
       wrap-aware order, so it holds 205 unused request credits where the
       block granted 17 to 48 in the next 100 cycles.
     - Credit loop broken after an initialization. The partner may send up
       to about 190 flits per VC that no credit covers, which the store can
       only take from its shared slots.
     - The flit store zeroes a bundle's credits at its table's pulse, one
       or more cycles after ``bundle_init``, and now reports that cycle
       (``credit_cleared``). The path manager sets ``INIT_ACK`` only from
       the third cycle after the first such pulse that follows the bundle's
       last ``bundle_init``, and drops it from a timeout's flush until the
       zeroing that follows, so link transmit, which builds a control flit
       from the control info and the counts of one cycle, sends
       ``INIT_ACK`` only with counts granted after the initialization (unit
       interfaces, Flit store). The later ``INIT_ACK`` showed that the
       partner's first data flits can still carry ``INIT`` in a word held
       for its 16 cycles. Answering took them as stale data, dropped them
       and marked their PSNs, so the bundle's reorder window waited for
       BSN 0 of VC 0 for ever. A hard-decoded data flit now ends answering
       like a word with ``INIT`` clear, and is kept (interface
       specification, Bundle initialization exchange).
     - ``top_link`` seed 81 in the simulator, through the partner model's
       credit check, and on every top seed the top checker's assertion that
       ``INIT_ACK`` reaches link transmit only after the zeroing. The
       store's checker asserts the zeroed counts after each pulse, in the
       ``flit_store`` bench as well. ``top_link`` seed 63 (test
       ``init_ack_cleared``) covers the data flit that ends answering with
       ``INIT`` still set, through the scoreboard's delivery check.
   * - LF-15
     - Full-size synthesis of the whole block (``make synth``, unit
       ``tro_top``) missed the clock by 15.8 ps in its timing report at 39
       of the 50 worst endpoints, from a soft decoder's state register
       through its valid, the soft flit check's round-robin pick and the
       decoder select into the 400-bit beat mux, the payload word mux and
       the buffer's write, bypass and read enables. The soft flit check
       alone had 7 ps in the layout estimate.
     - Setup miss at 533 MHz at full size
     - The soft flit check registers each decoder beat before its CRC and
       payload buffer, enables buffer reads from flops with word 0 read
       before the grant, and selects its output mux from a delayed copy of
       the head entry. A result's request or event comes one cycle later
       (unit interfaces, Soft decoding).
     - ``make build/synth/tro_soft_rx.result`` (64 ps in the estimate), the
       whole block's ``make synth`` (no soft flit check path among its
       worst), the checker's beat register assertions, ``top_link`` seeds
       20 to 27, 80 and 81
   * - LF-16
     - The same whole-block run missed by 22.6 ps from the path manager's
       newest link-state counter into itself, through the bundle
       multiplexer, the 8-bit compare and an eight-step chain in path
       order, in which each path's apply waited on every lower path's.
     - Setup miss at 533 MHz at full size
     - Each received word finds its successor in its bundle from the
       received words alone, and the newest counter only picks where the
       chain starts, compared against all four bundles at once. The apply
       rule and its timing are unchanged. Configuration the path manager
       reads is registered.
     - The path manager checker's reference of the path-order rule
       (``a_take_path_order``, ``a_partner_view_path_order``), ``top_link``
       seeds 1, 2, 40 to 47, 60 to 66, 82 to 87 and 95 to 97, and the whole
       block's ``make synth``
   * - LF-17
     - A path of a bundle goes DOWN or STANDBY, and in that same cycle link
       transmit starts a control flit on another path of the bundle. The
       record's valid bit was registered a cycle behind the receive enable,
       so the flit carried the leaving path's record with ``REC_VALID``
       set, against the rule for missing records (Control flits).
     - One-cycle breach of the specification. No protocol effect seen,
       because ``RESTART_ACK`` falls in the same cycle.
     - The valid bit falls in the first cycle of DOWN or STANDBY.
     - The link receive checker's ``a_valid_follows_enable`` at the exact
       cycle, ``link_rx`` seeds, and the partner model's record check on
       every top seed
   * - LF-18
     - The flit store proof tied the bundle initialization and timeout
       inputs low, while the data corruption found in the previous round
       (a release on offer handed to the switch across an initialization
       while its slot was freed) lives exactly there.
     - Proof gap on a path that had held data corruption
     - The proof drives both inputs freely (a timeout is followed by an
       initialization in the next cycle) and asserts that an offered slot
       is still held in the store's slot table and that no release comes
       from a window older than its bundle's last initialization or
       timeout. Nothing failed.
     - ``make formal`` (``tro_flit_store`` bounded at depth 14, cover at
       20), ``make formal-deep`` (depth 15), and ``a_release_fresh`` in the
       flit store checker on every bench and top seed
   * - LF-19
     - The layout's port clock took one latency for both corners, from the
       earliest arrival of the clock tree at the fast corner to the latest
       at the slow one. The escalation queue's register-to-output paths
       were checked for hold against a capture 128 to 178 ps late, and hold
       repair grew the unit from 22,273 cells to 77,260. Paths from an
       input straight to an output needed a minimum delay of 113.8 ps as an
       exception.
     - Layout three times the size it needs, and an exception the top
       level would have to keep without a check
     - A timing mode for each corner, so the port clock follows that
       corner's own tree. The input-to-output exception is removed. The
       extra hold repair stays only for the units whose port bits feed
       macro pins directly (layout flow document).
     - ``make build/pnr/tro_esc_queue.result`` (47,788 cells, of which
       3,837 hold buffers) and every unit of ``make pnr``
   * - LF-20
     - CI took 54.6 minutes from a fresh clone against the half-hour aim.
       The top bench's Verilator build needs about 7 minutes on eight free
       cores, but beside the simulator runs and proofs it got about one and
       a half cores and took half an hour, and the mixed random seeds ran
       for up to 15 minutes each.
     - CI time, no effect on the design
     - The build's compile jobs follow the cores, code that runs once is
       compiled without optimization, the mixed seeds run a short window in
       ``make test`` (every event and check kept) and full length in
       ``make regress``, and CI runs every check but the Verilator builds
       at a lower priority.
     - The fresh-clone CI run given in the README
   * - LF-21
     - A fresh-clone CI run failed ``top_link`` seed 106 in Verilator. The
       replay buffer checker flagged a free of entry 10 on path 3 reported
       9 cycles after its ACK event, over its bound of 8, while the bench
       passed every check. The report port gives one report a cycle, lowest
       entry first, so a free waits behind every lower entry freed with it.
       The bound of 8 came from the proof at 4 entries and was kept at 32,
       and no bound on the report was specified.
     - Checker stricter than the specification. No loss, and no effect on
       the design.
     - The report order and latency are stated (unit interfaces, Replay
       buffer): three cycles after the ACK event, plus one cycle for each
       report given first, so 34 cycles at 32 entries. The checker takes
       ``REPLAY_ENTRIES`` + 2 as its bound, and ``a_report_idle`` adds that
       the port is idle for at most 2 cycles while a report waits. The RTL
       is unchanged.
     - ``top_link`` seed 106 in Verilator and the simulator, the
       ``replay_buffer`` bench's seeds (``a_report_idle`` fails with its
       bound lowered to 2, and on a copy of the RTL that reports every
       other cycle)
   * - LF-22
     - The last full-size synthesis of the whole block, on the RTL as
       committed, misses the clock by 10.8 ps in its timing report (TNS
       -20.5 ps, four endpoints) from a replay buffer window's timer
       register to the replay marks of its PSN entries
       (``local_mark_hit``). Two runs earlier in the round, on RTL that
       differed only in other units, met the clock with 25.6 ps and
       22.5 ps on the same path's unit.
     - Setup miss at 533 MHz at full size, within the spread between runs
     - The window makes the expiry compare a cycle ahead, on the timer and
       limit of the next cycle, and registers it, so the add and the 16-bit
       compare no longer sit in front of the closures. The closures take
       that register without the OR of the open bits, which closes nothing
       more, because no entry is open when the OR is low. Expiries and marks
       keep their cycles, so the mark lag that the proof and the checker
       bound is unchanged.
     - The replay buffer checker's ``a_timer_due`` (it fails on a copy of
       the RTL whose compare is one cycle late), the ``replay_buffer``
       bench's seeds in both simulators, the replay buffer's tasks of
       ``make formal``, and ``make build/synth/tro_replay_buffer.result``,
       where the path is no longer among the 50 worst endpoints. The whole
       block's ``make synth`` on the fix no longer shows the path among its
       50 worst endpoints (LF-23).
   * - LF-23
     - The first full-size synthesis with LF-22's fix misses the clock by
       153.9 ps in its timing report (TNS -4,666.7 ps). All 50 worst
       endpoints run from one path's ``ENABLE`` in ``PATH_CFG`` through the
       top's bundle membership compares, which pick the records and windows
       of each slice, into link transmit's header and chunk registers. The
       nets of that bit reach every slice and were left with slews of over
       400 ps.
     - Setup miss at 533 MHz at full size
     - The top takes the bundle membership of records and windows from
       registers of ``PATH_CFG``, one cycle after a change takes effect
       (Unit interfaces, Link receive), which is harmless because
       ``BUNDLE`` and ``POSITION`` change only while the path is DOWN and
       a path keeps its window and records until the path manager takes it
       DOWN. The next full-size run misses by 48.9 ps (TNS -1,081.1 ps) on
       other paths: the encoder's beat counter into its output data through
       nets of 135 and 58 loads with slews near 400 ps (the encoder alone
       has 411 ps to spare), the multipath scheduler's taken flags into its
       scores (55.6 ps in the unit alone) and a replay buffer's entry count
       into its free report. No further fix this round.
     - ``top_link`` seeds 1, 60, 62, 97, 98 and 112 in the simulator on the
       change, the whole CI, and ``make synth`` of ``tro_top``. The miss is
       listed in the README's known issues.
   * - LF-24
     - Path 0's control flits name next PSN 103 with ``PSN_LOW`` 81. The
       replay timer expires while flit 103 waits in link transmit, taken
       but not started, and closes its entry with the others, so
       ``PSN_LOW`` moves to 104. A bundle initialization's flush then drops
       flit 103, and the path went on from ``PSN_LOW``, because
       ``PSN_LOW`` never moves back. The next control flit shows 104, PSN
       103 is never sent, and link transmit's ``a_psn_line`` fires. The
       partner's window passes 103 through ``PSN_LOW``, so nothing is lost.
     - Breach of the header rule for control flits, no loss
     - ``PSN_LOW`` never passes the PSN that link transmit names as its
       next data flit's (``flush_psn``, its oldest flit not yet on the
       line). The replay buffer counts that flit's slot as open in its
       ``PSN_LOW`` search even after a timeout or path down has closed its
       entry, so after a flush the path always goes on from ``flush_psn``.
       The timed-out flit is still marked for replay and can go out on
       another path as well as its own, where the partner discards the
       second copy (interface specification, Replay buffer).
     - ``top_link`` seed 118 (fails on the RTL before the fix, in three of
       40 rounds), ``replay_buffer`` seed 9, the replay buffer checker's
       ``a_psn_low_held`` and ``a_psn_low_named``, link transmit's
       ``a_psn_low_line``, the replay buffer's bounded proof
       (``make formal``), and the partner model's PSN check on every top
       seed, which now reports a PSN passed over as an error
   * - LF-25
     - Paths 0 to 3 each escalate six blocks back to back with the queue
       idle. The four first requests are granted in one cycle, and the
       copies run one after another. Path 2's copy ends and its load into a
       soft decoder starts, and path 1's copy, which got the write port
       last, is abandoned while that load runs. The escalation queue
       checker kept the load as an index into its queue of granted blocks,
       so deleting path 1's block, which lay ahead of path 2's, moved the
       index to path 3's block, and ``a_load_data`` fired at load beat 5.
     - Checker fault, no effect on the design
     - The checker gives each granted block a serial number, keeps the
       serial of the block being loaded and finds the block by it at every
       beat, and ``a_load_kept`` asserts that a loading block stays in the
       queue. No other checker keeps a queue index across a delete.
     - ``esc_queue`` seeds 1 and 2 (a case that abandons the last copy of
       a burst during the first copy's load) and ``top_link`` seed 119,
       both failing with the old checker
   * - LF-26
     - The full-size synthesis misses 533 MHz in its timing report, on the
       release RTL by 53.6 ps at one path's score in the multipath
       scheduler, and after that was mended by 67.6 ps at the path
       manager's last acknowledged base. Each time a register of the
       smallest drive fed tens to hundreds of loads through a gate or two
       that synthesis left unbuffered, with slews over 500 ps, and which
       such net failed changed with every tree.
     - Setup miss at 533 MHz at full size
     - Registers that drove such loads on paths near the period got copies,
       one per group of readers and kept apart in synthesis, or decodes
       formed a cycle ahead: the path manager's bundle, position, ACK
       record select and bundle members, the multipath scheduler's score
       order, rooms, round totals and scores, the register block's counter
       write selects, the flit store's read hits, commit destination and
       release and discard marks, link transmit's read and frame state,
       link receive's window round and the hard decoder's step and frame
       word selects. Each change is meant to keep its unit's ports as
       they were, cycle for cycle. The benches and checkers pass on it, and
       link receive's window was proved equal to its old RTL. A proof of
       an earlier form of the multipath scheduler's change against its old
       RTL ended undecided, and the other units were not compared.
       Because the whole block is never laid out and its report counts
       wide nets unbuffered, synthesis builds it for 90% of the period.
       It then meets the clock with 146.6 ps in the report and 197 ps in
       the estimate. Built for the full period it gives 29 ps in the
       estimate and -180.2 ps in the report, at the encoder's beat count
       from ``m_tx_ready``, which stays listed.
     - Each unit checker asserts that every copy and every decode formed a
       cycle ahead equals its source (for example ``a_record_select``,
       ``a_round_ahead``, ``a_rd_hit_copies``, ``a_frame_copies``,
       ``a_round_place_copies``, ``a_engine_start_copies``), each shown to
       fire on a planted fault in a copy of the RTL. The unit benches,
       ``top_link`` in both simulators, the flit store proofs, the unit
       layouts and equivalence proofs, ``make synth`` of ``tro_top`` and
       the gate-level ``top_link`` seed 1 on its netlist
   * - LF-27
     - The partner requests an initialization of bundle 0, and its control
       flits carry the credits that its store grants while it requests. The
       block initializes, answers and merges those counts, which the
       specification allows while answering, so the switch grants flits of
       BSN 0 onward and link transmit sends them ahead of control flits.
       The block's first control flits with ``INIT_ACK`` are lost on the
       line. A data flit of the new numbering reaches the partner while it
       still requests, is discarded and has its PSN acknowledged, so the
       block frees its data entry, and the partner's fresh reorder window
       waits for that BSN for ever. Two ends of this design meet it in
       either direction. Found by reasoning about a frame order seen in
       ``top_link`` seed 118.
     - Data loss and hang of a bundle and VC
     - The top passes the multipath scheduler's room to the switch only
       while the output bundle runs, so no new flit is granted for a bundle
       that is requesting or answering, as the transmit fill rule already
       asked (interface specification, Transmit fill and Bundle
       initialization exchange; unit interfaces, Multipath scheduler and
       switch).
     - ``top_link`` seed 120 (fails on the RTL before the fix, with 53 to
       62 such flits in three of six rounds in the simulator), with the
       partner model marking the PSNs of the data it discards while not
       running, as link receive does, and the top checker's
       ``a_new_flit_running`` on every top seed (it fires on the RTL before
       the fix in seed 120)
   * - LF-28
     - The partner sends a data flit just before it requests an
       initialization, and skew between the paths lets the flit reach the
       block after the block has initialized on the request. The flit ends
       the block's answering, as any hard-decoded data flit does, before
       ``INIT_ACK`` has gone out. The partner goes on requesting, the block
       ignores its ``INIT`` words for the 1,024-cycle guard and then
       initializes a second time, discarding the flits it took in between.
     - A second initialization about 1,040 cycles late, with its discards
       counted, no loss outside an initialization
     - None. A data flit cannot tell that it was sent before the request,
       and ending answering only on a word with ``INIT`` clear would drop
       the partner's first data flits of the new numbering, which can still
       show ``INIT`` for the 16 cycles of its hold (Answering row). The
       block's behaviour follows the specification.
     - ``top_link`` seed 118 in Verilator, whose scoreboard allows the loss
       at every flush of path 0
