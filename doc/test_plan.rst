Troilite-LL test plan
=====================

We verify the block against the interface specification, with one
transaction-level reference model in Python (NumPy and galois) and
self-checking SystemVerilog testbenches built from tasks and bus-functional
models. The tests and the model are written from the specification, not from
the RTL. Expected values come from the model or from an independent
implementation (galois for the component code, zlib for the CRC), never from
the design. Where the RTL and the specification disagree, the specification
decides which one is fixed.

Every testbench runs in the simulator with assertions on and in Verilator for
line and branch coverage, on the fixed seeds in its ``seeds`` file. Random
tests draw from ``$urandom`` on the seed. Every test applies backpressure
where its unit has a ready signal, injects errors, and resets the unit in
mid-traffic, with an access in the first cycle after reset.

Status
------

The tests below exist and run in ``make test`` (benches on every seed in both
simulators, and the model's pytest tests). Every other line of this plan is
planned, and its status changes as the tests land.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Status
     - Notes
   * - Hard decoder bench (``hard_decoder``)
     - runs
     - Directed and random blocks from the model, escalation handshake,
       abort, restart, reset, random start state
   * - Escalation copy bench (``esc_queue``)
     - runs
     - Eight soft holds and the queue, with escalations whose blocks end in
       one cycle: at the PHY's fastest sustained rate every placement of the
       idle cycles that matters to two copies, and at the line rate 8-cycle
       bursts, idle cycles that slow the first copy and random spacings,
       each checked against the copies that the interface specification
       gives as sure to reach a decoder. One case turns the request round
       robin to path 2 with a refused request and then escalates paths 0 to
       3 in one cycle with blocks every 11 cycles, so the copies go 2, 3, 0
       and 1 and path 1's copy is abandoned while path 2's load runs. Every
       loaded word is checked against the hold word the bench wrote. The
       decoders take every load beat, and the unit is reset before each
       case, not in mid-traffic.
   * - Datapath loop bench (``datapath_loop``)
     - runs
     - Encoder into lane model into adapter and decoder, skew, gaps, noise,
       lock loss in a block, lane slip, random start state
   * - Common cells' benches (``common_*``)
     - runs
     - RAM wrappers, FIFO, arbiter, CRC-32 step, flit check, clock gate
   * - Register bench (``csr``)
     - runs
     - Every register, the wait state, refusals, interrupts, counters,
       resets, random start state
   * - Reference model tests
     - runs
     - Component code against galois, CRC against zlib, frame, channel,
       vectors, link model start, soft decoders
   * - Soft decoding accuracy
     - runs outside CI
     - ``make accuracy``, 10,000 blocks
   * - Protocol models
     - runs outside CI
     - ``make model``, messages and replay pipeline
   * - Replay buffer bench (``replay_buffer``)
     - runs
     - Full-size and 4-entry units against a model of the specification's
       rules: ACK, NAK, timeout and path-down orders, events between paths,
       flush, reads meeting copies, reset in mid-traffic, the order of
       replay offers while lower entries are marked again (seed 8), and a
       replay timeout while link transmit holds flits, followed by a flush
       that drops them (seed 9)
   * - Flit store bench (``flit_store``)
     - runs
     - Classification at the window edges, a group held full, wrap,
       initialization and timeout with flits held, credits, an
       initialization or timeout input around the start of a release, a
       commit at the window's far end just after the window steps, and the
       write grant deadline of a writer that asks again seven cycles after
       its grant while every other writer asks
   * - Soft decoder bench (``soft_decoder``)
     - runs
     - Two decoders bit-exact against the fixed-point model on 2,000 noise
       blocks and directed stopping points, random start state
   * - Top-level bench (``top_link``)
     - runs
     - Fourteen tests chosen by seed: bring-up, eight paths, latency, loss
       and replay, short bundles, lost ACKs and miscorrection, wrap and tail
       loss, duplicates, credits and backpressure, reset, restart and
       position change, throughput, random
   * - Soft-path tests at the top (``top_link`` seeds 20 to 27)
     - runs
     - Escalated block in order, queue overflow, a path lost during soft
       decoding, soft miscorrection, soft failure, ignored fields of
       soft-decoded data and control flits, NAK held while a block is pending
   * - Health and power tests at the top (``top_link`` seeds 40 to 47)
     - runs
     - Bad path with noise both ways and in each direction, low load with
       consolidation and wake, leader choice, drain with a lost replay, the
       only alternate parked, the last usable path lost
   * - Register and control tests at the top (``top_link`` seeds 60 to 66)
     - runs
     - Every address of the map read after reset and after a second reset,
       reset values, read-only, counter and write-one-to-clear writes,
       unmapped and unaligned addresses, refused writes, an access in the
       first cycle after reset, path and bundle status while running,
       counter saturation, and every interrupt raised by its event, seen on
       ``irq`` only when enabled and cleared. ``OVER_CREDIT`` needs a
       partner that skips 300 BSNs, and only the rising power timeout is
       driven. The park flags, ``PARKED`` and a nonzero health figure are
       not driven, because the partner model neither parks nor adds noise
       here.
   * - Closure tests at the top (``top_link`` seeds 80 to 99)
     - runs
     - Soft commits across a bundle stop, receive silence both ways,
       link-state words withheld across many counter steps, wakes asked
       for by either end with slow PHY power, the new status registers
       under traffic, replay path choice by health, the credit loop of
       four-path bundles at full load, and a partner that restarts twice
       while the block waits for its ``RESTART`` clear.
   * - Credit bound, parked records, repeated losses, escalation ends,
       idle credits, the flush's PSNs, soft bursts, a replay timeout
       just before a flush, a copy abandoned during the load of an
       earlier copy of its burst, and data of the answering block against
       a partner that still requests (``top_link`` seeds 110 to 120)
     - runs
     - The unused credits of every partner against the specification's
       bound and the rule for missing records on every control flit, on
       every seed; a load that moves between two four-path bundles, a path
       parked at both ends and woken, repeated losses on one path with
       a bound on the replay wait, escalations cut short by a DOWN, the
       credits of a VC left idle by an initialization, the PSNs of frames
       just after an initialization's flush, soft results of bundles other
       than 0, and escalations that start in one cycle on several paths.
       See the section on these tests below.
   * - Mixed random test at the top (``top_link`` seeds 100 and up)
     - runs
     - Each seed draws a layout of two to four bundles, then runs six
       events in a random order between stretches of uniform or bursty
       traffic on both VCs, with PHY backpressure both ways and random
       register reads. See the section on the mixed random test below.
       ``make test`` runs seeds 100 to 107 short and ``make regress`` the 64
       seeds of its list at full length (see below). A mixed seed holds up to 3 GB
       in the simulator, so the top bench's ``seeds`` file spreads seeds 100
       to 107 among the directed seeds, and ``make test`` does not start
       them all at once.
   * - Random start state
     - runs
     - Every module that a bench compiles from ``rtl/`` and the macro
       models, found through the bench's file lists, starts each run from a
       random state. The simulator starts them from a random two-state value
       drawn from the seed, and Verilator builds the bench with unique random
       initial values. The partner loop bench has no design module.
   * - Register header (``dv/model/tests/test_register_header.py``)
     - runs
     - Addresses, reset values, field positions, interrupt bits, counter
       indices and state codes of ``sw/tro_regs.h`` against the register
       map of the interface specification
   * - Formal proofs
     - runs
     - FIFO, arbiter, flit store at 16 slots and a window of 4 with its
       write arbiter at nine writers, replay buffer at 4 data entries
       (``make formal``), and the deeper bounded tasks outside CI
       (``make formal-deep``)
   * - Gate-level runs (``make gls``)
     - runs outside CI
     - Hard decoder and datapath loop benches on their units' netlists, and
       the top bench's smoke test on the whole block's netlist, each from
       unknown register and RAM values. All three pass.
   * - Mutation table
     - runs
     - Rows of the common cells, adapter, encoder, hard decoder, register
       block, flit store, replay buffer and soft decoder; the rest are drawn
       as their units pass their tests

Reference model
---------------

The model has a float Chase-Pyndiah decoder, the bit-exact fixed-point
decoder of the specification, a hard decoder, and a link model that predicts
the flits each output delivers. It makes noisy blocks from fixed seeds. Its
own checks come first: galois's BCH(63,57) codec must agree with its encoder
and hard decoder on random words with up to one error per row, and zlib must
agree with its CRC on random frames.

The soft-decoding accuracy target is measured on the model. At the noise
point where the float decoder's frame error rate is near 1e-2, the fixed-point
decoder's rate over 10,000 blocks must be at most 1.5 times the float figure.
The soft decoder bench then ties the RTL to the fixed-point model.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Tests
     - Cover points
   * - Receive adapter
     - Directed: lock on each lane, skew 0 to 16 beats, skew 17, marker with
       8 and 9 bit errors, three and two missed markers, gaps inside a block,
       inside a marker and on the marker beat. Random: gap patterns and
       skews on noisy markers.
     - ``lock_cg``: ``spread_0`` and ``spread_max`` (lock at a skew spread
       of 0 and 16 beats). ``datapath_loop_cg``: ``lock_loss_mid_block``,
       ``lock_rise`` (every lock, relocks included). ``slip_cp``:
       ``slipped_block_ok``, a block across a lane slip that still decodes to
       the frame sent, which needs lane words that the slip leaves unchanged,
       so the loop's vector set holds a run of four all-zero frames every 128
       vectors and every slip reaches one. Gap: a gap on a marker
       beat has no bin, because the lane model makes the gaps and the bench
       does not record where they fall against the markers.
   * - Hard decoder
     - Directed: zero-syndrome blocks pass unchanged, one error per row,
       double errors, errors at shortened positions, a correction that
       points at a shortened position. Random: noisy blocks against the
       model's hard decoder, with escalation and corrected counts compared.
     - ``hard_decoder_cg``: one ``kind_cp`` bin per case kind (such as
       ``kind_second_pass``, ``kind_residual_square`` and
       ``kind_corrected_saturation``), ``verdict_escalate``,
       ``block_abort``. Gap: back-to-back blocks every 8 cycles has no bin,
       although the back-to-back test drives that rate.
   * - Encoder
     - Random frames against galois, marker insertion every 1,025 beats,
       ``m_tx_ready`` throttling
     - ``ready_low_cg`` (``datapath_loop``): ``ready_low_on_marker``,
       ``ready_low_on_last_beat``
   * - Soft decoder
     - Bit-exact against the fixed-point model on 2,000 blocks, early stop,
       failure after eight half-iterations, ties in the least reliable
       search and in the metrics, rows without surviving candidates
     - ``soft_decoder_cg``: ``stop_after_half_1`` to
       ``stop_after_half_8``, ``concurrent_word_missing``,
       ``soft_input_saturated`` (R') and ``extrinsic_saturated`` (W)
   * - Escalation queue
     - Full queue refusal, simultaneous requests for the last entry,
       abandoned copy, oldest-first dispatch
     - ``case_cg`` (``esc_queue``): ``lost_cp.some`` (abandoned copy) and
       ``abort_in_load_cp.during_load``. Gap: full queue refusal and
       simultaneous requests for the last entry have no bin. The hard
       decoder's side of a refusal and of a
       grant in the request's first cycle is ``hard_decoder_cg``
       ``esc_refuse`` and ``esc_same_cycle_answer``.
   * - Link receive and flit check
     - CRC and residue checks on random frames, bad ``KIND``, window updates,
       NAK rule with and without pending blocks, soft results of current and
       old epochs
     - ``event_cg`` (``link_rx``): ``nak_held_by_pending``. Gap: a control
       flit confirming a gap has no bin, because no seed of the bench sends
       a control flit after a lost one.
   * - Replay buffer
     - ACK, NAK and timeout on one entry, merged records in one cycle,
       generation mismatch, replay on another path, marks across a restart,
       an entry waiting while the entries offered before it are NAKed again,
       a timeout while link transmit holds flits
     - ``replay_buffer_cg``: ``dup_naks`` (two NAK records in one cycle),
       ``down_merges`` (records merged with a path down) and
       ``held_timeouts`` (a timeout while link transmit holds flits). Gap: the
       other event pairs in one cycle and the last PSN entry kept for
       replay have no bin.
   * - Flit store
     - Classification at d = 0, 255, 256, 511, 512 and 1023, duplicate in
       window, nine writers with one group full, cut-through release, an
       initialization or timeout input in the cycle a release starts and
       one cycle either side, a commit at d = 255 and 256 in the cycle after
       the head's release
     - ``write_wait_cg``: ``nine``. ``commit_cg``: ``window_wrap`` and the
       distance bins ``d_0`` to ``d_1023``. ``release_input_cg``,
       ``offer_cg`` and ``window_step_cg`` for the last two. Gap: both
       groups busy has no bin. The bench samples one group held full
       (``event_cg`` ``one_group_full``).
   * - Switch and multipath scheduler
     - Response priority with one request grant in eight, credit stall of
       one VC, weight shares, replay path by state, health figure and round
       robin, no take beyond the registered room
     - Gap: no bin. Both units run only in the top bench, which has no
       covergroup of them yet.
   * - Path manager
     - Health figure against the model, hysteresis and hold times, park and
       wake sequences, power timeouts
     - Gap: no bin. The unit runs only in the top bench, which has no
       covergroup of it yet.
   * - Registers
     - Every register's reset value and access, unmapped and unaligned
       addresses, refused writes, write and increment in one cycle,
       clear and set of one interrupt bit in one cycle, PREADY low in the
       first access cycle and high in the second, status read while its
       input changes every cycle
     - ``access_cg`` (``csr``): every ``reason_cp`` bin. ``event_cg``:
       ``saturation``, ``wait_state``, ``first_cycle_read``,
       ``first_cycle_write``.

Top-level tests
---------------

The top-level testbench connects a partner model to every path. It plays the
far end of the link protocol, makes noisy soft bits on each lane, and sends
and checks memory traffic. An APB bus-functional model programs the block.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus and check
     - Target
   * - ``top_smoke``
     - One bundle of two paths, clean lines, fast path only. Every flit
       delivered once and in order.
     - Build order step one
   * - ``top_latency``
     - Lone flits with no contention, last beat in to first beat out
     - At most 48 cycles
   * - ``top_throughput``
     - All eight paths at line rate, uniform random traffic, raw BER 1e-5,
       100,000 cycles
     - At least 98% of payload, no loss
   * - ``top_bad_path``
     - One path raised to raw BER 1e-3
     - Under 10% of its bundle's flits within 20,000 cycles
   * - ``top_low_load``
     - 25% load, then a burst
     - Two of four paths in standby within 20,000 cycles, wake without loss
   * - ``top_down_in_soft``
     - A path goes down while one of its blocks is in soft decoding
     - Late result dropped as a duplicate
   * - ``top_wrap``
     - A retransmission straddles the wrap of the PSN and the BSN
     - Delivered once, in order
   * - ``top_standby_alternate``
     - A loss while the only alternate path is in standby
     - Replay on the original path and a wake
   * - ``top_miscorrection``
     - A pattern that the hard decoder miscorrects
     - Caught by the CRC, NAKed and replayed
   * - ``top_lost_ack``
     - The flit that carries an ACK record is lost
     - Nothing lost, no spurious replay
   * - ``top_reset``
     - Global reset in mid-traffic, an APB access and a beat in the first
       cycle after reset, one end reset alone
     - Bundle reinitialized, held flits counted
   * - ``top_restart``
     - Lock loss, power timeout and health-forced restarts in mid-traffic
     - No loss, path returns DEGRADED
   * - ``top_errors``
     - Over-credit flit, unrouted destination, bundle timeout, bundle or
       position mismatch
     - Outcomes of the error table, counters and interrupts
   * - ``top_backpressure``
     - Random ``m_tx_ready`` on every path
     - No loss, ``m_tx_data`` held while not ready
   * - ``top_random_start``
     - Design started from a random state, then reset
     - Every control output known after reset

Closure tests
~~~~~~~~~~~~~

Each closure test is a seed of the top-level bench. A monitor bound to the soft flit check records every slot grant and commit
with the bundle state, and flags any soft-decoded flit kept although its
bundle stopped running between its grant and its commit. The line model can
be muted, so that a path keeps its markers (and lock) but carries only zero
blocks, which fail the CRC. A partner path can also be held deaf, locked but
receiving no beat, as a PHY behaves whose far end has powered down, and can
be made to drop its lock. It can also be taken DOWN in its restart exchange,
with or without lock, as a cleared enable would. A block path can be held
deaf too, and then finds no lock.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Seed
     - Test
     - Stimulus and check
   * - 80
     - ``closure_soft_timeout_window``
     - A soft-damaged flit of bundle 0 is timed from its damage to the soft
       flit check's grant and commit, and a bundle timeout of 16 cycles
       (both paths disabled) is timed from its write. Later attempts aim the
       timeout at the cycles after the grant. When it lands there the
       commit must have ``keep`` low, ``INIT_DISCARD`` must grow, and new
       flits then run past the old BSNs under the delivery scoreboard.
   * - 81
     - ``closure_soft_init_window``
     - The partner asks for a new initialization on running paths. An
       ``INIT`` that arrives while a block of the bundle is pending is
       ignored, so the initialization itself can never fall between a soft
       slot grant and its commit. The test lands the ``INIT``'s arrival
       there instead. Path 1's line is ready 998 cycles in 1,000, so its
       blocks drift against path 0's, and each attempt waits until they
       arrive one cycle after where a grant falls. The flit must be kept,
       bundle 0 must stop only after the commit, ``INIT_DISCARD`` must grow,
       and new flits then run past the old BSNs under the delivery
       scoreboard. The flit store checker sees that the reads of slots that
       link transmit took before the initialization are of slots still
       held.
   * - 82
     - ``closure_silence_into_block``
     - ``SILENCE_LIMIT`` 300 at both ends. The line into path 0 is muted
       under traffic. Path 0 must still be ACTIVE with lock halfway, go DOWN
       between 300 and 450 cycles after the mute (``PATH_STATUS`` polled),
       and count one ``DOWN``. The partner replays the lost flits on path
       1, and after the mute ends nothing is lost or duplicated.
   * - 83
     - ``closure_silence_out_of_block``
     - The line out of path 0 is muted. The partner model applies the same
       rule, goes down once and restarts, and the block takes path 0 DOWN
       on the ``RESTART`` it shows. The block replays its open flits on
       path 1.
   * - 84
     - ``closure_link_state_gap``
     - Bundle 1, where the partner leads. Both lines into the block are
       muted while the partner starts and cancels drains on path 1 until its
       counter has moved 12 steps (13 when it must end draining). After the
       mute the block must show ``PARTNER_PARK`` within 400 cycles, take no
       path DOWN, and park path 1 within 4,000 cycles.
   * - 85
     - ``closure_link_state_gap_boundary``
     - The same at 56 or 57 steps with ``SILENCE_LIMIT`` 1,023, and the gap
       must stay under the limit.
   * - 86
     - ``closure_far_end_wake``
     - The block parks a path at low load. Its PHY acknowledgment then takes
       2,000 cycles, and the partner, allowed a queue of 64 flits, wakes the
       path for its own backlog over 16. The path must come back usable no
       sooner than the acknowledgment allows, with no power timeout and no
       loss.
   * - 87
     - ``closure_block_wake``
     - The block's ``BACKLOG_LIMIT`` is 16 and the partner's PHY takes 1,500
       to 3,000 cycles to power up, drawn at the wake. The block wakes the
       parked path, the partner follows without a backlog wake of its own,
       and the path is usable no sooner than 1,500 cycles after it left
       STANDBY.
   * - 88
     - ``closure_rx_counters``
     - ``RX_CNT`` is zero on clean lines. Three alignment markers into path
       1 with lane 2 inverted, and every block between them clean, take the
       path DOWN at the third marker with exactly one ``LOCK_LOSS``, one
       ``DOWN`` and no ``DESKEW_ERROR``. A slipped lane would not do, since
       it corrupts every block and receive silence takes the path DOWN
       before the lock is lost. A lane into path 0 24 beats late for 6,000 cycles
       (only that line's lanes are refilled) gives 1 to 6 ``DESKEW_ERROR``
       counts, at most one per marker period, and none on path 1.
   * - 89
     - ``closure_escalation_status``
     - Two soft-damaged blocks on each of eight paths at once. ``ESC_STATUS``
       is polled during the burst and must show 1 to 4 entries, and zero
       when idle. ``ESC_REFUSED`` must be between 1 and the sum of the paths'
       ``OVERFLOW`` counts, and every escalation must end once.
   * - 90
     - ``closure_soft_status``
     - ``SOFT_STATUS`` is zero before any decode. A block with the long
       soft pattern must show ``BUSY`` while decoded and then exactly the
       half-iteration count that the pattern file's generator got from the
       fixed-point model (6), the other decoder zero. A second block with the
       square pattern must show its count (1).
   * - 91
     - ``closure_path_queue``
     - Two bundles of two paths. ``PATH_QUEUE`` is zero with every flit
       acknowledged. Partner 0 then sends to bundle 1 for 200 cycles while
       the lines into paths 2 and 3 are muted, so no ACK comes back, and its
       source stops. ``REPLAY_DATA`` of paths 2 and 3 must equal
       ``REPLAY_PSN`` and lie between the data flits the bench saw the path
       send and 16 more, and return to zero once the ACKs come back. A
       soft-decoded block of path 0 shows ``PENDING`` 1 on path 0 alone, and
       0 after its result.
   * - 92
     - ``closure_backlog``
     - Partner 1 holds its releases while partner 0 sends only to bundle 1.
       Once everything is blocked, ``BACKLOG[1][v]`` must equal what partner
       0 sent on VC v less what partner 1 holds, stay unchanged over 100
       cycles, and ``BACKLOG[0][v]`` must be zero. All return to zero after
       the release.
   * - 93
     - ``closure_replay_health``
     - Three paths. Path 2 is ACTIVE with a figure from noise into it, and
       path 1 is DEGRADED through the partner's view with a figure of zero
       (the block's own thresholds are out of reach). Six losses of path 0
       flits must all be replayed on path 2. Then the noise moves to the
       line into path 1, both are ACTIVE, and six more must go to path 2,
       the lower H. Neither the lower position nor the lower figure alone
       gives these answers.
   * - 94
     - ``closure_replay_round_robin``
     - Three clean paths with H zero. Six losses of path 0 flits must be
       replayed on paths 1 and 2 in turn, three each.
   * - 95
     - ``closure_down_while_waking``
     - Path 0 is disabled and enabled again with the line out of the block
       muted until the block has lock, so the partner first decodes the
       block's request and its ``RESTART_ACK`` together. While the partner
       waits for a word with ``RESTART`` clear (the line into the block is
       now muted), the block disables the path again. It comes back the same
       way, so the block hears the partner well before the partner hears the
       new request. The partner must go down on its lock loss, both ends must
       run a new exchange and the bundle must be up within 12,000 cycles,
       with nothing lost or duplicated.
   * - 96
     - ``closure_stale_restart_ack``
     - As seed 95 up to the second disable, but the partner's path keeps
       its lock and hears nothing, and its silence limit is lifted, so it
       goes on answering the block's old request. The block comes back with
       the other epoch and must take at least one control flit with that
       ``RESTART_ACK`` while WAKING. The partner then loses its lock. The
       bundle must be up within 6,000 cycles of that, after exactly one
       more restart at the partner, with matching epochs in both directions,
       no further DOWN of path 0 and no flit taken as old epoch. The path
       manager's checker fails if the block stops requesting on an answer
       whose record lacks its epoch.
   * - 97
     - ``closure_restart_after_answer``
     - Path 0 is disabled and enabled again with the block deaf until the
       partner has taken its request, then the partner deaf while the block
       takes the partner's request and ``RESTART_ACK``. The block must have
       stopped requesting while the partner still shows ``RESTART``. The
       partner then loses its lock and starts a new exchange with the other
       epoch. The block must ask again, and the bundle must come up with the
       same checks as seed 96.
   * - 98
     - ``closure_bundle_full_load``
     - Two bundles of four paths, every line at the line rate of the
       throughput test (ready 779 cycles in 1,000) with raw BER 1e-5 both
       ways, destinations spread over both outputs and half the
       transactions on each VC, with no gap between them. The first phase
       sends one flit a transaction, the second runs of 1 to 15 flits to
       one destination on one VC. Each phase runs 3,000 cycles and then the
       bench's window (10,000 cycles, ``+throughput_cycles``), in which
       each bundle's delivered share of its payload capacity is printed,
       with the switch backlog of each output at the start and end of the
       window, so that a share below capacity can be told from an output
       that the random destinations offered fewer flits.
       The requirements give no figure for one bundle, so the share is not
       checked. The checks are the scoreboard's, the unused credits each
       partner holds, the longest wait of any stream (both below), and
       ``OVER_CREDIT`` zero on both bundles with its interrupt never raised.
   * - 99
     - ``closure_double_partner_restart``
     - The case of design review LF-3 at its settings: ``RESTART_HOLDOFF``
       260, ``SILENCE_LIMIT`` 1,023 at both ends and a PHY power-up of 20
       cycles. As in seed 97, the block takes the partner's request and
       answer and stops requesting. The partner then loses its lock, and 284
       cycles later, still without lock, goes DOWN again, so its epoch comes
       back to the one the block accepted. The line into the block is muted
       for 573 cycles from the first DOWN, as long as the block hears
       nothing in the review's example. The mute stands in for the hold-offs,
       power-ups and flights that the partner model and the bench's lines
       do not have. The block must stay WAKING with lock, take no request of
       the middle epoch, take the partner's new requests without asking
       again, and finish once the partner locks and takes its old
       ``RESTART_ACK``. The partner then waits for a request that never
       comes. It has no ``WAKE_TIMEOUT``, so ``DOWN_TIMEOUTS`` (4, with
       ``REPLAY_TIMEOUT`` 1,200) must take path 0 DOWN 4,784 to 6,064 cycles
       after the block finished, with exactly four replay timeouts. The
       upper bound allows 300 cycles after each expiry for the next new
       flit on the path. The path must then come up at both ends within
       6,000 cycles with matching epochs, carry flits both ways and drain
       with nothing lost or duplicated. The test fails if the stall is not
       reached, for example if the block asks again. The partner model
       takes an answer on any control flit of the path, as step 3 of the
       restart exchange says. Taken only in a flit of an accepted epoch,
       the old answer would be ignored and the stall would never arise.

A receiver can take a newer link-state word as older only after 128 missed
counter steps. The sender holds each change for 16 cycles, so that gap is at
least 2,032 cycles without an applied word, less the 112 cycles a word can
age. While a path of the bundle is up, receive silence takes it DOWN after
at most ``SILENCE_LIMIT`` cycles, which cannot be set above 1,023, and a
bundle with no path up takes its next word from a restart exchange, whose
``RESTART`` is applied whatever its counter. The longest gap we can build
at the ports is therefore just under 1,023 cycles, about 60 steps, and seed
85 runs it at 56 or 57.

Seed 98 takes its two limits from the specification's credit and switch
rules. The partner sees fewer unused credits than the block counts, because
grants reach it late and it counts a flit as used when it sends it. While a
VC is in use, the block lends a shared credit only while the unused credits
are fewer than 16 plus the flits the bundle and VC stored in the previous
128-cycle epoch, and the count takes one more grant late. An epoch stores
at most 16 blocks from each of four paths with two more that link receive
held from before it, and 4 results from each soft decoder (a block takes at
least 32 cycles there) with one of each waiting, so the partner must never
hold more than 16 + 1 + 72 + 10 = 99 unused credits on one VC, the bound of
the interface specification (Credits and BSNs). This is well inside the
reorder window of 256 slots, which the specification also fixes. The
partner model checks the same bound on every seed (below). The test also
prints the unused credits each partner still holds after the drain, 38 to
48 per VC, which the bound allows, because credits lent while the VC was
busy stay with the partner.

A stream is a source bundle, VC and destination. It waits from its last
delivery, or from when the source handed over its oldest undelivered flit if
that is later, until its next delivery. In the worst case the specification
allows, the stream's next flit is lost on the line into the block and again
on the line out, and each time goes out again only when the replay timer
expires (1,200 cycles) after the longest flight of a flit (about 240
cycles). With the fast path (48 cycles) that makes 2,928 cycles. Up to a
reorder window of 256 flits of the same source and VC can then be queued
behind it, all for one output whose four paths take a block every 10.3
cycles each. Responses get at least every second grant of that output
(round robin between the two sources), so a response stream must never wait
more than 2,928 + 1,319 = 4,247 cycles. Requests get at least one grant in
sixteen (one in eight while requests wait, shared by the two sources), which
gives 2,928 + 10,548 = 13,476 cycles. That is longer than one phase, so for
requests the check can only catch a stream that stops across both phases.
The longest waits of each phase are printed beside their limits.

Credit bound, parked records and repeated losses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two checks in the partner model run on every seed of the top-level bench.
The first compares the partner's unused credits on each VC (its credit
limit G less its next BSN n) in every cycle in which its bundle runs with
the bound of the interface specification (Credits and BSNs), max(R, 27 +
18P), where P is the most paths the bundle has had since reset and R the
reservation (16, or ``+reserve``). A VC on which the partner has sent no new
flit since it last initialized the bundle is held to max(R, 17) instead,
because the block has stored nothing of it in any epoch since then. The
second reads every control flit the
block sends. A missing record must be zero throughout, and a present one
must have bit 0 of its map clear. The bench copies the block's
``phy_pwr_req`` of each path into the partner, which is low exactly while
the path is DOWN or STANDBY. A record of a position whose path at the block
has been powered down for more than 400 cycles (a flight of 240 cycles and
the block time by which a control flit is built ahead of its first beat,
with margin) must be absent. Once that path is powered again, a present
record must carry an epoch that the partner sent in a ``RESTART_REQ`` on
that path after a flight before the power-up and before the flit arrived. The partner model
cannot see the accept itself, so this catches a record that comes back
before any request could have been accepted, or with the epoch of the
exchange before the park. A control flit that names another bundle or
position than the path it arrives on is skipped, because the mismatch tests
wire such paths on purpose. Either check fails the run as a protocol error
of the partner. The top checker asserts on every seed that a path's control
content shows ``INIT_ACK`` only from the cycle after the store has zeroed the
credits of the bundle's last initialization, and never in the cycle of a
``bundle_flush`` or ``bundle_init`` of the bundle (design review, LF-14).
With ``INIT_ACK`` sent before the credit zeroing, applied to a copy of the
RTL, seed 81 fails that assertion at each of its six initializations, with
205 and 263 credits at the one the partner model reports.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Seed
     - Test
     - Stimulus and check
   * - 110
     - ``release_load_move``
     - Two bundles of four paths at the line rate with raw BER 1e-5 and
       parking off at both ends. Bundle 0 is busy in both directions, its
       source sending one-flit transactions on both VCs to destinations
       routed back to bundle 0, while bundle 1 sends only control flits.
       After 6,000 cycles the load moves to bundle 1, and 6,000 cycles
       later back to bundle 0. The newly busy bundle's delivered share of
       its payload capacity over the 4,000 cycles from each move is printed
       beside the uniform share of seed 98, and the unused credits of both
       partners are printed after each phase and after the drain. Checks:
       the scoreboard (no loss, duplicate or reordering), the credit bound
       on every cycle, the bound of 99 for four paths, delivery after every
       move, and ``OVER_CREDIT`` zero with its interrupt never raised.
   * - 111
     - ``release_park_records``
     - Four paths of bundle 0 at a quarter of the line rate (the load of
       seed 43) until one path is parked at both ends, held parked for
       3,000 cycles, then full load until that path is usable again.
       Checks: the record rule on every control flit, at least 10 control
       flits checked for the parked position while it was down, at least
       one control flit without its record between its power-up and the
       first with it, and that first record carrying the partner's new
       epoch.
   * - 112
     - ``release_repeated_losses``
     - Bundle 0 of four paths and bundle 1 of two at the line rate, with
       traffic on both VCs to both bundles. Three rounds on path 1 of
       bundle 0: the partner loses six of the block's data flits in a row
       on that path and damages six of its own there (line damage and bad
       CRC in turn), then after 3,000 cycles it loses every block the path
       brings for 1,600 cycles, control flits too, which takes longer than
       the replay timer. The partner's silence limit is raised to 4,000
       cycles for these blackouts. Checks: the scoreboard, every data flit
       the partner lost stored there later within its replay wait bound
       (below), block replays on the other three paths at least as many as
       lost flits, at least one replay timeout of path 1 per blackout, path
       1 never DOWN, and the partner's own lost flits replayed.
   * - 113
     - ``release_escalation_ends``
     - Bundle 0 on paths 0 and 1 at the line rate, clean lines with no
       lane skew and traffic on both VCs. The bench counts path 0's beats
       into the block from its markers, so it knows the last beat of each
       soft-damaged block, and notes the cycle in which ``phy_pwr_req``
       of path 0 falls (DOWN). In the enable sweep one data flit a try is
       damaged with the square pattern, and path 0's enable is cleared so
       that the DOWN falls 14 to 46 cycles after the block's last beat,
       one offset a try (33 tries), before the path is enabled again. In
       the silence sweep partner path 0 sends only control flits: three
       with a bad CRC, one soft-damaged and then bad CRCs again, with
       ``SILENCE_LIMIT`` set per try so that the DOWN falls across the
       same offsets (16 tries). Checks: after each try, once ``PENDING``
       of both paths is zero, ``ESCALATED`` rose by exactly the rises of
       ``SOFT_OK``, ``SOFT_FAIL`` and ``OVERFLOW`` on each path, and the
       totals agree at the end; every offset from 27 to 38 cycles reached
       by an enable try whose block escalated, and at least one of them by
       a silence try; the scoreboard. The tries whose copy was cut short
       (an ``OVERFLOW``, or no end at all) are counted and printed.
   * - 114
     - ``release_idle_credits``
     - Bundle 0 of two paths with the default ``RESERVE`` of 16. In each
       of four rounds the partner sends on both VCs at about 0.08 flits a
       cycle each, for 800, 800, 400 and 1,600 cycles. It then stops one
       VC (responses in rounds 0 and 2, requests in 1 and 3), waits until
       none of that VC's flits is queued, and initializes the bundle.
       From the ``INIT_ACK`` on, its unused credits on the idle VC (credit
       limit less next BSN) are read at every falling edge for 1,500
       cycles. Checks: the initialization answered, credit received on
       the idle VC, at most max(R, 17) = 17 unused credits there (the
       largest is printed), the partner model's bound, and the scoreboard
       with the initialization's discards allowed.
   * - 115
     - ``release_flush_psn``
     - Bundle 0 on two paths with clean lines and traffic of about 0.04
       flits a cycle per VC in both directions. In each of 40 tries the
       partner sends a block of path 0 with the seven-half-iteration soft
       pattern and, 0 to 120 cycles after the block's ``ESCALATED`` counter
       moves (in steps of 3), starts an initialization. The block must
       ignore the INIT while the block is pending and initialize on a later
       one, just after the flits held behind the soft flit's BSN are
       released, so some of them are taken by a link transmit just before
       the flush. Checks: the PSN rules of the partner model (below) on
       every frame, the scoreboard across the initializations (a flit may
       be discarded, never doubled or reordered), a soft result for every
       block, and the INIT meeting a pending block in at least half the
       tries and data flits reaching the partner around the flush in at
       least half of them. A taken flit that the flush drops gives its PSN
       back, so the next data flit carries it. The test prints in how many
       tries a PSN was passed over and in how many a PSN rule broke.
   * - 116
     - ``release_soft_other_bundle``
     - Bundle 1 alone on paths 6 and 7, no path in bundle 0, light traffic
       on clean lines. Three data blocks that fail the residual check and
       that the soft decoder recovers (``soft_square.hex``) are sent one at
       a time, alternating between the two positions. The block and the
       partners are then reset, and the same runs with bundle 2 on paths 2
       and 3 and with bundle 3 on paths 4 and 5, so each bundle has the
       first soft result after a reset. Checks: the bound checkers, the
       scoreboard of each placement, every escalation decoded
       (``ESCALATED`` = ``SOFT_OK`` = 3, no ``SOFT_FAIL`` or ``OVERFLOW``)
       once nothing is pending, ``FLIT_RX`` equal to the flits sent, and no
       duplicate, NAK or replay.
   * - 117
     - ``release_escalation_burst``
     - Four bundles of two paths with full traffic, no lane skew and every
       line into the block on one shared beat pattern, so all blocks start
       in the same cycles. The partners on paths 0, 2, 4 and 6 damage the
       next data block of each at once (``soft_square.hex``), with the
       queue and both decoders idle. Three at once and four at once at one
       block every 9 cycles, each with the line's empty cycle after every
       one of the eight beats in turn, then three and four at once twice at
       the line rate (77.9% of cycles, spread evenly), then one and two at
       once twice at one block every 9 cycles. Checks per burst: the start
       cycles of the damaged blocks at the block's port are equal, one
       escalation on each chosen path and none elsewhere, nothing pending
       and the queue empty afterwards, ``ESCALATED`` = ``SOFT_OK`` +
       ``SOFT_FAIL`` + ``OVERFLOW`` on every path, no ``SOFT_FAIL``, at
       least the expected number decoded (below), ``ESC_REFUSED``
       unchanged, and each partner's NAKs equal to its bundle's lost
       copies. The scoreboard covers the replays of lost copies.
   * - 118
     - ``release_timeout_flush``
     - Bundle 0 on paths 0 and 1 and bundle 1 on paths 2 and 3, clean lines
       with 5% input gaps on paths 0 and 1, traffic across the block at
       about 0.075 flits a cycle per VC each way, and ``REPLAY_TIMEOUT`` at
       300. In each of 40 rounds partner 0's headers carry only position
       1's record and its control flits on both paths have a bad CRC, so
       path 0's replay timer expires. Partner 0 then requests an
       initialization timed from link transmit's ``PSN_LOW`` so that the
       flush comes 2 cycles before to 7 cycles after the expiry, and its
       control flits get through again. Checks: in every round path 0's
       frames keep the PSN order across the flush and the first data flit
       after it carries the PSN named last; the partner model's PSN rules;
       the scoreboard with the discards of every initialization allowed,
       also of a second one that a data flit sent before the request can
       bring by ending the block's answering early; at least
       one round with control flits naming N up to the flush, no data flit
       N started, and ``TIMEOUT`` of path 0 rising between a read after
       the first of them and a read ended by the flush; and at least one
       round in which flit N was taken before the expiry and dropped by the
       flush. Both counts are printed.
   * - 119
     - ``release_escalation_load``
     - Bundles 0 and 1 on paths 0 and 1 and on paths 2 and 3 with full
       traffic, no lane skew and one shared beat pattern on the lines into
       the block. In each of 12 tries, with nothing pending and the queue
       and both decoders idle, the raw BER into the block on paths 0 to 3
       rises to 2% to 4% for exactly six blocks. The tries take a block
       every 10, 11 and 12 cycles in turn and move the blocks one beat
       against the pattern. A monitor on the escalation queue's ports
       records the grants and every copy abandoned while the load of a copy
       granted in the same cycle, which had the write port first, runs.
       Checks per try: the window's first requests are paths 0 to 3
       granted in one cycle, every window block is a data flit, six
       escalations on each path, and ``ESCALATED`` = ``SOFT_OK`` +
       ``SOFT_FAIL`` + ``OVERFLOW`` once nothing is pending. At least one
       try must abandon a lower-numbered path's copy during a
       higher-numbered path's load of the same burst (the count is
       printed), and the scoreboard checks delivery once and in order.
   * - 120
     - ``release_answer_early_data``
     - Bundle 0 on paths 0 and 1 and bundle 1 on paths 2 and 3, with
       partner 1's traffic crossing the block to bundle 0, so flits for
       bundle 0 wait at the switch whenever the block has no credit.
       Partner 0 marks the PSN of every data flit that it discards while its
       bundle is not running, as link receive does. In each of 6 rounds,
       1,500 cycles apart, partner 0 requests an initialization of bundle 0
       and loses the block's first 4 control flits after the block starts
       answering, so it goes on requesting for a few block times while it
       grants its reserved credits. Checks: no data flit that path 0
       started more than 4 cycles after the block's flush reaches partner 0
       while it requests (flits of the old numbering still on the line are
       discarded, as they should be), each initialization answered and
       ended, and the scoreboard with the initializations' discards allowed,
       so a flit of the new numbering lost to such a discard fails it.

The replay wait of seed 112 runs from the cycle the partner loses one of
the block's data flits to the cycle a copy of it is stored at the partner.
Its bound is built from the interface specification: flights of at most
240 cycles (Timing rules), the replay timer of 1,200 cycles, 32 data
entries a path, and one block every 10.3 cycles at the line rate, taken as
11. A NAK acts only on the base of its record, so a run of losses on one
path is NAKed one flit per round trip. The round trip carries the path's
next ``PSN_LOW`` to the partner in one block and brings the NAK back on one
of the next four blocks of a partner path, 2 x 240 + 5 x 11 = 535 cycles. A
marked entry's replay reads six beats of the lossy path's RAM, one read at
a time, in the two or more cycles of every eight that copies of new flits
leave free, so 26 cycles a replay. The replay then waits for a block
boundary and a marker on its own path and flies, 2 x 11 + 240 = 262
cycles. With the replay buffer's offers fair (oldest marked entry first, or
round robin after the last one offered), a marked entry waits at most for
the other marked entries of its path. A flit lost in a burst of six thus
waits at most 6 x (535 + 26) + 262 = 3,628 cycles. A flit lost in a
blackout of 1,600 cycles is marked when the replay timer expires, at most
1,200 cycles plus a round trip after the path's last acknowledged flit, or,
if it was sent after that expiry, by the NAKs after the blackout, one round
trip for each open entry ahead of it. It waits at most 1,600 + 1,200 + 535
+ 32 x (535 + 26) + 262 = 21,549 cycles. The bounds assume flights of up to
240 cycles, while the bench's lines are far shorter, so they are loose and
catch only a replay that waits far too long, such as one starved by
entries that are marked again ahead of it.

The partner model also checks the PSNs of the block's frames on every seed,
path by path, against the interface specification (Header, Link-state word
and Bundle initialization exchange). A data flit takes the path's next PSN
and a control flit names it, in its header and in ``NEXT_PSN`` alike. So
after a control flit that names PSN n, the next frame of the path must
show n, and no frame may show a PSN older than the one after the last data
flit. A frame that shows a newer PSN passes over PSNs that were never sent,
which the check reports as an error, since a flit dropped before it started
gives its PSN to the path's next data flit. After one, no ``PSN_LOW`` may
hold a passed-over PSN open and the partner must never be about to NAK one.
From the first control flit with ``INIT_ACK`` of a run until the path's
next data flit, every frame must show ``PSN_LOW`` equal to its next PSN,
because the
initialization closed every open PSN entry of the bundle's paths. The
tracking starts again after any block that the partner could not decode or
did not hear, on a lock loss, on a new epoch and on every restart flit,
since a lost block can hide a data flit.

Seed 117 expects at least min(n, N) of n escalations of one cycle to reach
a decoder, where N is the number that the interface specification
(Escalation) makes sure at that rate. The hold keeps six blocks and the
verdict comes 18 cycles after a block's last beat (Unit interfaces, Hard
decoder). At one block every 9 cycles a hold slot is written again 54
cycles after its block started and the verdict comes at cycle 25, so a
granted copy has about 29 cycles for its eight words, and copies served
one after another fit two of them. The test takes N = 2 at that rate
(``RELEASE_SURE_FASTEST``). At the line rate blocks can follow 8 cycles
apart and idle cycles can slow the first copy, so the specification makes
only the first sure there, and the test takes N = 1
(``RELEASE_SURE_LINE``). Both constants are in
``top_link_release_soft.svh``.

Review cases
------------

Each case of the design review gets a test that reproduces its failing case.
Counterexamples from the protocol models become tests as well (PM-1 to
PM-3). "Also covered by" names a protocol model only where that model hits
a cover for the case.

.. list-table::
   :header-rows: 1
   :widths: 10 45 25 20

   * - Case
     - Test that reproduces it
     - Also covered by
     - Status
   * - DR-1
     - Replay buffer: two NAK records for one entry in one cycle, and a NAK
       with the timer expiry
     - protocol model (replay pipeline), protocol model (messages)
     - runs in ``replay_buffer``
   * - DR-2
     - ``top_restart`` on a one-path bundle, and the last usable path going
       down with marked entries
     - protocol model (messages)
     - runs in ``top_link`` seed 5; seeds 82 and 83 replay a silent path's flits on the other path
   * - DR-3
     - ``top_low_load`` with both ends at low load
     - protocol model (messages)
     - runs in ``top_link`` seeds 43 and 44
   * - DR-4
     - ``top_low_load`` with a park word forced through the soft decoder
     - protocol model (messages)
     - partly: ``top_link`` seed 27 ignores a soft-decoded control flit's link-state word; no test forces a park word through the soft decoder. Seeds 84 and 85 apply a park word after 12 to 57 withheld counter steps
   * - DR-5
     - Link receive: last data flit with a bad CRC, then control flits
     - protocol model (messages)
     - runs in ``top_link`` seed 7, at the top rather than in link receive alone
   * - DR-6
     - Flit store classification at d = 994, and ``top_wrap``
     - protocol model (messages)
     - runs in ``flit_store`` (distances 255 to 512) and ``top_link`` seed 8
   * - DR-7
     - ``top_reset``, one end reset alone
     - protocol model (messages)
     - runs in ``top_link`` seed 10; seed 81 lands an ``INIT`` between a soft slot grant and its commit
   * - DR-8
     - Registers: bundle change refused while up, and ``top_errors`` with a
       mismatched position
     - protocol model (messages)
     - runs in ``top_link`` seed 11
   * - DR-9
     - ``top_latency``
     -
     - runs in ``top_link`` seed 3
   * - DR-10
     - ``top_throughput``, escalations without path stalls
     -
     - partly: ``top_link`` seeds 21 and 25 escalate and overflow while the other paths run; no escalation under full line load
   * - DR-11
     - ``top_throughput`` with soft results under full line load
     -
     - partly: soft results reach the store in ``top_link`` seeds 20 to 27, at the line rate of one bundle; seed 80 stops the bundle between a soft slot grant and its commit, and seed 81 lands an ``INIT`` there
   * - DR-12
     - Flit store: nine writers with one group full
     -
     - runs in ``flit_store`` and ``top_link`` seed 9
   * - DR-13
     - Hard decoder: escalation copy overrun by a burst
     -
     - runs in ``hard_decoder``; refusals and abandoned copies answered by a NAK run in ``top_link`` seed 21, and seed 89 tells refusals (``ESC_REFUSED``) from abandoned copies
   * - SR-1
     - Link receive: soft-decoded flit with an old ACK record, credits and
       link-state word
     - protocol model (messages)
     - runs in ``top_link`` seeds 24 and 27
   * - SR-2
     - ``top_low_load`` with a drain while the path's data is replayed
       elsewhere
     - protocol model (messages)
     - runs in ``top_link`` seed 45
   * - SR-3
     - ``top_reset``, one end reset alone with its counter behind
     - protocol model (messages)
     - planned
   * - SR-4
     - Receive adapter: skewed lanes with gaps, and ``top_smoke`` checking
       that transmit valid never drops between blocks
     -
     - runs in ``top_link``, every test
   * - SR-5
     - ``top_bad_path`` with noise in one direction only
     -
     - runs in ``top_link`` seeds 41 and 42
   * - SR-6
     - Link receive: later PSN while a block waits for a queue entry
     - protocol model (messages)
     - runs in ``top_link`` seed 25
   * - PM-1
     - ``init_ack_cleared`` (``top_link`` seed 63): one path of the bundle
       restarts, then the partner alone is reset twice, the second time
       while this end still answers the first initialization. With every
       path DOWN the block must no longer show ``ANSWERING``, and the new
       ``INIT`` is answered.
     - protocol model (messages)
     - runs in ``top_link`` seed 63
   * - PM-2
     - ``init_after_soft_result`` (``top_link`` seed 64): the partner alone
       is reset while a block of path 0 is in soft decoding here, and path
       1, held in its restart exchange, brings the new ``INIT`` first. New
       flits then run past the old BSNs, so a late result in the fresh
       reorder window would be delivered in place of a new flit.
     - protocol model (messages)
     - runs in ``top_link`` seed 64
   * - PM-3
     - ``stale_credit`` (``top_link`` seed 65): the block alone is reset,
       and path 1 into it runs 96 beats behind path 0, so control flits the
       partner sent before it initialized arrive after ``INIT_ACK``. The
       partner then holds its releases, and no flit may go beyond its
       credit.
     - protocol model (messages)
     - runs in ``top_link`` seed 65

Sign-off checks
---------------

Coverage must reach 90% of the RTL's lines and branches, with every
exclusion given a reason, and hit every covergroup bin that is not listed
as a gap with its reason. The cover points above that have no bin yet are
open. The formal proofs show no loss, no duplication and progress within a
stated bound for the replay buffer and the flit store at 4 entries, and
every property is also a concurrent assertion run in simulation. Thirty one-line mutants, drawn once
across the units, must each be caught by a named test, with at most two
waived for a stated reason.

Mixed random test
~~~~~~~~~~~~~~~~~

The mixed test (``dv/tb/top_link/top_link_random.svh``) puts many of the
top-level cases on one seed, so that they meet in orders the directed tests
never try. Every seed runs each event below once, in an order drawn from the
seed. Between events the traffic, the line gaps and the PHY backpressure are
drawn again. Checks come from the delivery scoreboard (every flit once and in
order per source, VC and destination), the partner models (no protocol error,
nothing beyond credit), the port rules of the bench and the bound checkers.
Parking is held off outside its own event with a ``LOAD`` of 0x5000, so a
light stretch of traffic never parks a path by surprise.

``make test`` runs the mixed seeds short, with the plusarg ``+mixed_short``
that the bench's ``test_plusargs`` file gives every run of ``make test``. A
short run cuts the traffic between events, the noise window and the settling
after the noise, lost ACK, path down and reset events to a quarter. A seed
draws its layout and the order of its events before any traffic, so both
stay the same in a short run, while the details drawn later (such as the
noisy paths or the kind of path down) can differ. Every check of the table
below runs. The settling before and after the escalation overflow keeps its
full length, because its counters must be at rest when they are compared.
``make regress`` runs its seeds at full length.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Event
     - Stimulus
     - Checked
   * - Noise
     - Raw BER of 1e-4, 5e-4, 1e-3 or 2e-3 on the line into one or more
       paths for 1,500 to 2,700 cycles. The partner's line stays clean,
       because it decodes hard bits only.
     - Bundles usable again afterwards
   * - Escalation overflow
     - Soft damage on at least ten blocks at once, spread over every path
     - Every damaged block escalated, every escalation ended, at least one
       refused
   * - Lost ACK carriers
     - Flits that carry ACK records lost both ways, with one data flit lost
       or bad-CRC each way per bundle
     - Every loss applied
   * - Path down
     - A partner restart, a disable and enable by register, a lane slip or
       a dead line into the block, on a random path
     - Every bundle usable again
   * - Park and wake
     - Light load with ``PARK_HOLD`` of two windows, then ``LOAD_HIGH`` of
       one flit and full traffic
     - A path parked within 12,000 cycles, none left parked 8,000 cycles
       after the load rose
   * - Reset
     - The block alone reset under traffic for three to seven cycles, with
       a read of ``ID`` in the first cycle after reset
     - Every partner initializes its bundle again, the flits held at the
       reset are the only ones missing

The covergroup ``mixed_cg`` records the event, the noise level, the kind of
path down and whether the traffic was bursty when each event began. Each
seed hits every event bin, and the other bins are spread over the seeds.

Covergroups
~~~~~~~~~~~

Every bench samples its cover points into covergroups with named bins, and
``make coverage`` reads the bins from Verilator's coverage data
(``--coverage-user``) of every seed. Verilator's ``get_coverage()`` returns 0
and it ignores ``binsof``, so no bench reads its own coverage. Every
coverpoint names its bins, because automatic bins of an int-typed value
would split the whole int range into 64 bins that could never be hit.

Where a bench already counted a cover point, the counter stays and the
covergroup takes a sample in each cycle in which the count rises, read at
the falling edge. The hard decoder, datapath loop and soft decoder benches
still fail a run that misses one of their counted points, and the replay
buffer bench fails one that misses a scenario. The other benches sample their covergroups where the event is
seen.

The falling-edge sampling and the end-of-test check of the counted points
are written once, as the ``TRO_COVER_SAMPLE`` and ``TRO_COVER_CHECK`` macros
of ``dv/include/tro_bench.svh``, so such a bench declares only its points
(``cover_e``), their counts (``cover_count``) and its covergroup. The same
include holds the other pieces the benches share: the cycle watchdog, the
check task of the common-cell benches, the final line that the run script
reads, the reference byte table of the CRC-32 and the decoder checkers'
position check of the product code.

``make coverage`` fails a bench whose coverage data has no covergroup bin.
It also fails a bin that no seed hits, unless ``dv/coverage_gaps`` lists it
with its reason, and a listed gap that some seed hits. A bin's name is
``GROUP.COVERPOINT.BIN``, and bins of a module with several instances (the
two replay buffer agents, for example) are summed.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Covergroup (bench)
     - Bins
     - Not hit, and why
   * - ``access_cg`` (``csr``)
     - Register group of the access (12), read or write (2), PSLVERR cause
       or none (10), group crossed with read or write (24)
     - none
   * - ``event_cg`` (``csr``)
     - Back-to-back transfers, wait state, read and write in the first
       cycle after reset, reset in a setup and in an access phase, reset
       under counter traffic, interrupt set meeting its clear, counter write
       meeting an increment, saturation, bundle timeout with nothing to
       discard, ``irq`` rise and fall, ``s_apb_pready`` low in the first
       cycle of an access phase (14)
     - none
   * - ``hard_decoder_cg`` (``hard_decoder``)
     - Case kind of each verdict (13), verdicts ok and escalated, aborted
       block, blocks through the adapter (4), escalation grant, refusal,
       answer in the request's first cycle, copy, copy backpressure, stalled
       word held, waiting request, copy abort, withdrawal and drop (10),
       copy abort and drains at restart (6)
     - none
   * - ``datapath_loop_cg`` (``datapath_loop``)
     - Lock rise and loss, deskew error, adapter abort, lock loss in a
       block (5), encoder latency checked (1), ok frames against the frame
       sent, escalated verdict, stalled hold word (3), verdicts of slipped
       blocks, slipped blocks against the model, slipped blocks decoded ok
       (3)
     - none
   * - ``lock_cg`` (``datapath_loop``)
     - Skew spread at each lock: 0, 1 to 15, 16 (3)
     - none
   * - ``ready_low_cg`` (``datapath_loop``)
     - ``m_tx_ready`` low on a marker and on a block's last beat (2)
     - none
   * - ``soft_decoder_cg`` (``soft_decoder``)
     - Stop after half-iteration 0 to 8 and failure after 8 (10), clean,
       clean with shortened ones and stop-point kinds (3), the seven flags
       of the fixed-point model (7), noise points (10), output
       backpressure, both decoders busy, back-to-back loads, a load during
       the other decoder's unload and decode, reset while decoding, loading
       and unloading, a load in the first cycle after reset (9)
     - none
   * - ``replay_buffer_cg`` (``replay_buffer``)
     - PSN and generation wraps, duplicate NAK records in one cycle, NAK of
       an entry replayed here, mark event for an entry replayed elsewhere,
       a read meeting copies, records merged with path down, flush,
       timeout, NAK near the timer expiry, timeout closing the entry of a
       flit that link transmit holds (11)
     - none (summed over the full-size and the 4-entry agent)
   * - ``commit_cg`` (``flit_store``)
     - Outcome of each kept commit (4), distance from the next release at
       0, 255, 256, 511, 512 and 1023 (6), a stored flit past the window's
       wrap (1)
     - none
   * - ``write_wait_cg`` (``flit_store``)
     - Cycles from write request to grant: 0, 1 to 8, 9, more (4)
     - ``none`` and ``longer``. The store never grants a write in the first
       cycle of its request and always grants within nine cycles, so a hit of
       either would be a fault.
   * - ``event_cg`` (``flit_store``)
     - Initialization with flits held, timeout with flits queued, one
       writer group held full (3)
     - none
   * - ``release_input_cg`` (``flit_store``)
     - Initialization or timeout input (2) a cycle before, in or a cycle
       after the cycle a release starts (3), and their cross (6), the
       release started by a commit or by ready (2), each bundle (4) and VC
       (2)
     - none
   * - ``offer_cg`` (``flit_store``)
     - A release on offer in the input cycle, for the bundle under the
       input or for another (2)
     - ``to_own_output`` and ``to_other_output``. The store takes a waiting
       release off its port from the input cycle until the table's pulse,
       so neither can be hit.
   * - ``window_step_cg`` (``flit_store``)
     - Commit at the window's far end, or one past it, in the cycle after
       the head's release (2)
     - none
   * - ``event_cg`` (``link_rx``)
     - Data, control, escalated, lost and back-to-back frames (5), NAK
       sent, NAK held back by a pending block, soft result, a replay that
       fills the gap (4)
     - none (seeds 1 and 2; seed 3 is a listed failure and writes no coverage
       data)
   * - ``grant_cg`` (``link_rx``)
     - Store grant 1 to 8 and 9 cycles after the request (2)
     - none (seeds 1 and 2)
   * - ``partner_cg`` and ``layout_cg`` (``partner_loop``)
     - Replay, NAK, CRC error, corrected bit, decode failure, duplicate,
       old duplicate, control flit, restart, bundle mismatch,
       initialization, initialization discard and timeout at either
       partner (13), one to four paths and a reset of one end alone (6)
     - ``timeout``. Every loss is followed by a later PSN or a control flit,
       so no replay timer expires, and the bench fails a run in which one does
       (except at A after B's lone reset).
   * - ``fifo_cg`` (``common_fifo``)
     - Fill empty, partial and full (3), push and pop (4), clear with words
       held, push in the first cycle after reset (2)
     - none
   * - ``arbiter_cg`` (``common_rr_arbiter``)
     - No, one, several and all requesters (4), grant held without advance,
       priority wrap, a wait of N - 1 grants (3)
     - none
   * - ``ram_sp_cg`` and ``ram_1r1w_cg`` (``common_ram``)
     - Idle, read and write (3), read after a write of its word, first and
       last address (3), ports used (4), read meeting the write of its word,
       first and last address (3)
     - none
   * - ``gate_cg`` (``common_clock_gate``)
     - Gate closed, opened by the enable, by the test enable or by both (4),
       enable moved late in the low phase (1)
     - none
   * - ``step_cg`` (``common_crc32``)
     - Step widths 8, 32, 72 and 456 (4), from the all-ones value or
       another state (2)
     - none
   * - ``frame_cg`` and ``verdict_cg`` (``common_flit_check``)
     - Clean, swapped, aborted and restarted frames, back to back or with
       gaps (6), CRC and kind verdicts and their cross (8)
     - none
   * - ``mixed_cg`` (``top_link`` seeds 100 and up)
     - Event (6), noise level (4), kind of path down (4), uniform or bursty
       traffic (2), event crossed with traffic kind (12)
     - none. Each seed hits every event bin. The noise level follows the
       seed (seed minus 100, modulo 4), so seeds 100 to 107 take each level
       twice. One seed draws one kind of path down, so those bins and the
       cross need several seeds.

Flit store proof
~~~~~~~~~~~~~~~~

The flit store is proved at the formal size of the interface specification:
two paths, one bundle, 16 slots, three writers and a reorder window of 4. A
harness drives the writer and reader ports as the units description gives
them and keeps its own table of who owns each slot (a writer, the reorder
window, the switch, a reader, or nobody once dropped), built from the ports
alone. The solver picks one VC and one BSN to watch, as the FIFO proof
watches one word, and the harness counts the releases of each VC from reset
or from the last initialization, so it knows which BSN each release
carries. The payload banks are black boxes, because no property reads the
payload.

The solver drives ``bundle_init`` and ``bundle_flush`` freely, with a
timeout always followed by an initialization in the next cycle. The harness
then follows the rules of the unit interfaces. In the cycle of either input
the switch drops what it was handed, so the slots it held become dropped,
and no reader takes a slot. A commit taken up to the initialization input is
still classified against the old window in the next cycle, so at the end of
that cycle every slot of the window, the offer included, becomes dropped,
the watched flit is forgotten and the release count starts again from 0. A
dropped slot is the store's to free, so a later grant may take it, but it
must never be offered to the switch. For example, with ready low and BSN 0
on offer, an initialization takes the offer off the port, the slot becomes
dropped at the end of the next cycle, and an offer of that slot after the
hold fails ``a_release_stored``.

The write arbiter is also proved alone at full size (nine writers), for the
write grant deadline of the unit interfaces. A request raised by G + 7 of
the writer's last grant G is due in G + 9, and any other request nine cycles
after it is raised. The harness counts the cycles left to each writer's
deadline from the ports.

Only the slot range closes as an unbounded proof (the prove task, PDR). PDR
did not close the other properties of the store in 15 minutes with the
initialization and timeout inputs tied low, and has not been run on them with
the inputs free. It did not close the deadline at nine writers in 20 minutes.
These properties therefore stand as bounded proofs from reset. ``make formal`` runs the prove task, the bounded task (every
other property to depth 14), the write task (the arbiter at nine writers to
depth 14), the write cover task, which reaches a grant on the deadline cycle
and all nine writers waiting at once, and the cover task to depth 20, which
reaches every outcome of the watched commit, a release of the watched flit,
a slot read back, a release that waited four cycles, an initialization that
takes a standing offer off the port, a timeout followed by its
initialization with an offer standing, and a release after an
initialization. ``make formal-deep`` runs the deep task, every property but
the slot range to depth 15, in about 22 minutes on a loaded machine (10
minutes of processor time). Depth 14 is the first at which a round-robin
write arbiter fails the deadline, at step 13 both at three writers in the
store and at nine in the arbiter alone, as runs of both tasks on such an
arbiter showed. On a machine with a load
average of about 24 on eight cores, the bounded task took 11 minutes (3.6
minutes of processor time), the write task 8 (2.8), the cover task 3, and
the prove and write cover tasks under one each.

.. list-table::
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Result
   * - ``a_grant_slot_range``
     - A write grant names one of the 16 slots
     - Proved, unbounded
   * - ``a_grant_slot_free``
     - A write grant names a slot that nobody owns or that was dropped, so
       every granted write finds a slot and no slot is owned twice
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_write_deadline``
     - Every writer is granted by its deadline
     - Bounded, depth 14 (15 in ``make formal-deep``) at three writers,
       and 14 at nine
   * - ``a_release_stored``
     - An offer names a slot held by the reorder window, so a flit is
       released once, and a freed, duplicate or dropped slot never
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_release_held``
     - The offered slot is still held in the store's slot table
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_watch_outcome``
     - A commit of the watched BSN is stored, a duplicate, beyond credit or
       an old duplicate exactly as its distance from the head and the
       watched entry give it
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_watch_order``
     - The release that carries the watched BSN is the flit stored with it,
       with its destination
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_watch_unique``
     - The watched flit is never released in the place of another BSN
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_watch_kept``
     - The watched flit keeps its slot and stays within the window ahead of
       the release until the switch takes it or an initialization drops it,
       so nothing stored is lost
     - Bounded, depth 14 (15 in ``make formal-deep``)
   * - ``a_watch_progress``
     - Once the watched flit is the next of its VC, the switch takes it
       within 8 cycles, not counting the cycles of an initialization or
       timeout that drops it
     - Bounded, depth 14 (15 in ``make formal-deep``)

The proof assumes the following of its environment:

- Reset is applied in the first cycle and may come again at any time.
- A writer holds its request until the grant, sends word k in cycle G + 1 +
  k, and raises its commit at any time after the grant, for the slot it was
  given and with a fixed descriptor until done. It may ask again from
  G + 5, but only once its commit is done, so it has at most one slot that
  it has not committed. Keep, VC, BSN and destination are free, and the
  bundle is 0.
- A reader requests only a slot that the switch has taken and no other
  reader holds, and holds the request until the grant. At most one reader
  takes a slot a cycle, none in the cycle of an initialization or timeout
  input, and the take is shown on ``taken_valid``.
- Every destination routes to bundle 0, which stays usable, and the
  reservations are one slot per VC. With one bundle, an input of the
  flit's output bundle is always one of its input bundle too.
- Ready is free, except that it is never low for three cycles in a row
  while a release is offered. The readers need no fairness, because the
  release does not wait for them.
- At nine writers, the arbiter has a free slot in every cycle, which is
  what the slot per writer that the credits never lend out is there for.
  Within the flit store proof's depth the store cannot run out of slots.

The checker of the flit store carries the same properties as concurrent
assertions over every slot and BSN, with initialization, timeouts,
unrouted flits and every writer included (``a_wr_deadline``,
``a_release_fresh`` and ``a_handshake_live`` among them), and the flit
store bench and the top bench run them. There the progress bound is four
cycles per bundle and VC, and a wait is not counted while ready stays low
for longer or an initialization or timeout holds the release. In the bench's
directed deadline case, writer 0 asks again in G + 7 while the eight other
writers ask for the first time. A round-robin write arbiter fails it,
granting writer 0 in G + 16.

Replay buffer proof
~~~~~~~~~~~~~~~~~~~

The replay buffer is proved with 4 data entries, built from the same RTL, and
its full PSN window of 64. The harness plays link transmit, the multipath
scheduler, two link receive ports and two other paths, and keeps a shadow
of each data entry built from the ports alone: whether the entry holds a
flit, the generation the contract gives it, the PSN of the flit's current
transmission on this path, and what the ports have shown since the flit was
taken. An ACK is a record of the transmit epoch whose map bit covers that
PSN or whose base has passed it, or an ACK event from another path with the
entry's generation. A mark is a NAK of that PSN, a timer expiry or restart
while it is open, or a mark event of the entry's generation. New flits carry
their entry and a count of the flits the entry has held in their
descriptor, so every free report names one flit. The payload RAM is a black
box.

PDR did not close these properties in 20 minutes, so they stand as bounded
proofs from reset. ``make formal`` runs the bounded task, every property to
depth 11. ``make formal-deep`` runs the deep task, every property to depth
12, and the cover task to depth 10. A depth of 11 holds a flit's send, a NAK,
its mark, the request, a grant elsewhere, that path's ACK event and the
reuse of the entry. The earliest mark lands in step 6, so the 14-cycle
request bound is not reached at that depth. It is split in two: the lag
from a mark at the ports to the mark in the data entry, at most 3 cycles and
reached in full, and the wait from the data entry's mark to the request,
which the offer proof below bounds without a depth.
The cover task reaches a reuse after an ACK, free reports before and after
reuse, replays on this path and elsewhere, marks by NAK, event, timeout,
path down and standby, all four entries in use and a flush of live entries.
The cover task with its cover of a mark lag of 3 cycles (``c_mark_lag``)
has not been run. A bounded run with the lag bound lowered
to 2 fails at step 7, so the lag of 3 is reached within the bounded depth.

.. list-table::
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Result
   * - ``a_reuse_acked``
     - A data entry goes to a new flit only after an ACK of the flit it
       holds, or a flush
     - Bounded, depth 12
   * - ``a_report_acked``
     - A free report names a flit that was ACKed, once
     - Bounded, depth 12
   * - ``a_entries_free_acked``
     - ``entries_free`` rises only when every flit held was ACKed
     - Bounded, depth 12
   * - ``a_replay_marked``
     - A replay request names a held flit, with its current generation and
       descriptor, and comes only after a mark since the flit was last
       granted
     - Bounded, depth 12
   * - ``a_replay_progress``
     - A marked flit that was not ACKed is requested within 12 cycles,
       while every request is granted within 2 cycles
     - Bounded, depth 12
   * - ``a_report_progress``
     - A flit freed by an ACK event is reported within 8 cycles
     - Bounded, depth 12
   * - ``a_sent_recorded``
     - A flit taken outside a restart gets the next PSN
     - Bounded, depth 12
   * - ``a_psn_low_held``
     - ``PSN_LOW`` never passes ``flush_psn``, the PSN of link transmit's
       oldest flit not yet started
     - Bounded, depth 12
   * - ``a_flush_resume``
     - After a flush, ``PSN_LOW`` and the next PSN are the flush PSN (the
       next PSN one more with a flit taken in the flush cycle)
     - Bounded, depth 12
   * - ``a_mark_lag``
     - A mark that the ports have made shows in the data entry within 3
       cycles, unless the flit is ACKed or requested first
     - Bounded, depth 12, reached
   * - ``a_replay_fair``
     - A marked entry is offered after at most 3 offers of other entries
     - Bounded, depth 12; unbounded in the offer proof

The first three properties together say that no flit is lost: its data entry
is freed only by an ACK of one of its own transmissions with a matching
generation. The fourth says that no flit is replayed twice for one mark.

The proof assumes the following of its environment:

- Reset is applied in the first cycle and may come again at any time.
  Path down comes with restart, every restart inverts the transmit epoch,
  and for three cycles after a restart ends no flit is sent and no record of
  the new epoch arrives. The restart exchange takes far longer than that.
- Link transmit sends a new flit only with ``room_new`` and a replay only
  with ``room_replay``, never during restart. A replay of this path's entry
  is sent here in the cycle of its grant, and any other replay carries
  another path's reference.
- Every replay request is granted within 2 cycles, here or on another path.
- Another path sends exactly one ACK or mark event for each replay it was
  granted, with the reference it got. Events of the two generations before
  the current one may come at any time, and events for other paths' entries
  are free.
- ACK records are free on two ports, with maps of 8 PSNs from their base,
  more than a run of depth 12 can send. The other six ports and the RAM
  traffic are idle or free.
- The replay timer limit is 6 cycles, so timeouts fall within the depth.
- ``flush_psn`` is the PSN of link transmit's oldest flit not yet started,
  or the next PSN when it holds none. Link transmit holds at most three
  flits, starts at most one a cycle, in the order taken, at a free choice
  of cycle, and drops them all at a flush or a restart. A flit taken in the
  flush cycle drops nothing, so ``flush_psn`` is then the next PSN. The
  offer proof below takes the same rule.

The offer proof (``tro_replay_buffer_fair``) takes the same buffer at 4
data entries with no ACK records, free mark and ACK events from two other
paths, timeouts and restarts, and reads the marks from the buffer's
registers. It counts, for each marked entry that is not on offer, the
offers of other entries taken and the cycles waited. Offers go round robin
from the entry of the last offer, so an entry that waits is 1 to 4 entries
ahead of it, and each offer of another entry moves the last offer closer.
Two potentials, the count plus that distance plus one for an offer showing
(at most 4), and the cycles plus what the distance and the grant wait still
allow (at most 10), are asserted as well, and with them PDR closes the
proof. The bound in offers needs no assumption on the grants; the bound in
cycles holds while every request is granted within 2 cycles. The cover task
reaches an offer at each bound exactly, at step 12 and step 15 from reset.

.. list-table::
   :header-rows: 1
   :widths: 26 48 26

   * - Property
     - Meaning
     - Result
   * - ``a_replay_fair``
     - A marked entry is offered after at most 3 offers of other entries
     - Proved
   * - ``a_offer_wait``
     - A marked entry is offered within 10 cycles of its mark, while every
       request is granted within 2 cycles
     - Proved
   * - ``a_fair_potential``, ``a_wait_potential``
     - The invariants that make the two bounds inductive
     - Proved

The checker of the replay buffer carries the same properties as concurrent
assertions over every data entry, with all eight record and event ports, and
they run in the replay buffer bench (32 and 4 entries) and in the top bench.
There a wait for a replay request is not counted after a request has waited
more than 2 cycles for its grant, and the bound in offers is
``REPLAY_ENTRIES`` - 1 (31 at full size). A free report may wait behind
the reports of the other entries, so the checker's report bound is
``REPLAY_ENTRIES`` + 2 cycles (34 at full size) where the proof at 4 entries
uses 8, and ``a_report_idle`` adds that the report port is idle for at most
2 cycles while a report waits.

Gate-level tests
----------------

``make gls`` runs benches on synthesized netlists in place of their RTL,
outside CI. The simulator takes the kit's cell models without their timing
and the macro models of ``dv/macros``, and every register and RAM word starts
unknown, so the run also shows that reset alone brings the netlist to known
outputs. A generated monitor is bound to each netlist. From the first cycle
after reset it counts the cycles in which a control output is unknown, and
the transfers whose fields are unknown while their valid is high. Where the
valid is a vector, each bit gates its own slice of the field (bit 2 of
``m_tx_valid`` gates ``m_tx_data[1535:1024]``). A run passes when the bench
passes, the monitor has checked cycles and at least one transfer of each
valid, and it has counted no unknown.

.. list-table::
   :header-rows: 1
   :widths: 16 24 12 24 24

   * - Bench
     - Netlists
     - Seeds
     - Known on every cycle
     - Known while valid
   * - ``hard_decoder``
     - receive adapter, hard decoder
     - all
     - valids, aborts, requests, lock and deskew flags
     - beats, data, reliabilities, verdicts, tags, arrivals
   * - ``datapath_loop``
     - encoder, receive adapter, hard decoder
     - all
     - as above, and the encoder's ``s_frame_ready`` and ``m_tx_valid``
     - as above, and the encoder's ``m_tx_data``
   * - ``top_link``
     - the whole block (``tro_top``)
     - 1
     - ``m_tx_valid``, ``phy_pwr_req``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``irq``
     - ``s_apb_prdata`` with ``s_apb_pready``, each path's ``m_tx_data``
       with its bit of ``m_tx_valid``

Seed 1 of the top bench is the smoke test. Two paths of bundle 0 come up,
carry traffic for 4,000 cycles and drain, and the scoreboard and the block's
flit counters check every flit (in the RTL the links are up at cycle 2,109
and 1,003 flits are delivered). The other seeds of the top bench are not run
at gate level.

A checker whose bind connects anything other than the netlist's ports is
left out, because a flat netlist keeps nothing else. On the whole block this
leaves out the top checker, and the unit checkers and the soft commit
monitors find no module to bind to, so the top bench checks the netlist only
at its ports and through its scoreboard. The closure tests 8, 9 and 10
(seeds 96, 97 and 99) read signals inside the block, and the release tests
8 to 10 (seeds 118 to 120) read monitors bound inside it. They are compiled
only when ``TRO_GATE_LEVEL`` is not defined, which only the gate-level run
defines, so at gate level those six seeds fail as tests that do not exist.

Known issues
------------

Failing seeds are listed in ``dv/known_failures`` with their reasons and stay
in the suite.

The flit store bench checks that no release is on offer in the cycle of an
initialization or timeout input. The store takes a waiting release off its
port from that cycle for the hold (Unit interfaces, Flit store), so the case
cannot be reached, and the two bins of ``offer_cg`` are listed in
``dv/coverage_gaps``.
