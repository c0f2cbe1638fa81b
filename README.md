# Troilite-LL

Troilite-LL is an eight-path multipath link layer and 4x4 bundle switch for a rack-scale memory-pooling fabric. Every 400-byte flit travels in a 64x64 product code of (64,57) extended Hamming words. A cheap hard decoder handles almost every block, and only the blocks it cannot clear go to one of two shared Chase-Pyndiah soft decoders. Lost flits are replayed on another path of their bundle, bundles of one to four paths are put back in order and switched, and idle paths are parked. The RTL is Verilog-2005 for one 533 MHz clock on ASAP7.

```
               tro_path (x8)                                      shared
 s_rx --> rx_adapter --> hard_decoder ------------> link_rx ---------------> flit_store --> switch_sched
                          |  (soft hold)             ^   | acks, credits,        ^             | grants
                          v                          |   v state                 | read        v
                      esc_queue --> soft_decoder x2 -+  replay_buffer <----- multipath_sched <--+
                                                         |  ^ data entries        ^
 m_tx <-- pc_encoder <-- link_tx <-----------------------+  +---- replays --------+
                                                        path_manager (health, power)   csr (APB) --> irq
```

Each path has its own slice. The receive adapter locks on the alignment markers and deskews the four lanes, the hard decoder corrects each block with two row-then-column SEC-DED passes and escalates what it cannot clear, link receive checks the CRC and keeps the path's sequence window, and on the way out link transmit builds the frames that the product-code encoder protects. The slices share the two soft decoders behind a four-entry escalation queue, a 512-slot flit store that puts each bundle's flits back in order, the switch scheduler, the multipath scheduler, the path and power manager, and the APB registers.

## Status

This is release 1.0. Every feature of the requirements is built, and no data corruption or hang is known; one restart case of the design review (LF-3) stalls a path until a timeout ends it, under settings that the defaults rule out, and `top_link` seed 99 shows it ending with nothing lost. It does not pass every sign-off check: the last full-size synthesis misses 533 MHz by 53.6 ps in its timing report, the unit port budget of the layout constraints adds up to more than one period between two units, and the soft decoder's own logic outside its submodules is not laid out. These and the other open cases are listed under Known issues.

Every unit is built and joined at the top, and the block carries traffic end to end. The top-level bench runs 73 tests by seed in the simulator and in Verilator: bring-up, loss, replay, reorder, wrap, duplicates, backpressure, reset and restart, the soft path (escalation, queue overflow, a path lost during soft decoding, soft miscorrection, fields of soft-decoded flits that must be ignored), health and power (bad paths, consolidation at low load, leader and follower, wake), the register map and interrupts, the protocol models' counterexamples, the closure tests (soft commits across a bundle stop, receive silence, withheld link-state words, wakes from either end with slow PHY power, every status register, replay path choice by health, restart answers that outlive a DOWN, a partner that restarts twice while the block waits for its answer, four-path bundles at full load), a load that moves between bundles, a path parked at both ends and woken, repeated losses on one path, escalations that a DOWN cuts short, the credits of a VC left idle by an initialization, the frames just after an initialization's flush, soft results of every bundle, escalations that start in one cycle on several paths, and eight seeds of a mixed random test. On every seed the link-partner model checks its unused credits against the specification's bound (max(R, 17) for a VC that has carried nothing since the initialization), every control flit of the block against the rule for missing records, and the PSNs of the block's frames against the header and initialization rules, and the top checker asserts that `INIT_ACK` goes out only with credit counts taken after the initialization. Every bench starts its flops and RAMs from a random state. The throughput, latency, accuracy and low-load targets are met, the bad-path target once the path has turned DEGRADED (see Known issues), the whole block met 533 MHz at full size in two synthesis runs of the previous round but misses by 53.6 ps in the last one, on the RTL as committed, and the top bench's smoke test passes on the whole block's netlist from unknown values.

| Part | Where | Tests |
|---|---|---|
| Shared definitions and the ports of every unit | `rtl/tro_defs.vh`, `rtl/**` | lint and elab of every unit and the top |
| Common cells: RAM wrappers over the ASAP7 SRAM macros, clock gate, FIFO, round-robin arbiter, CRC-32 step, flit check | `rtl/common/` | `dv/tb/common_*`, bound checkers |
| Receive adapter and product-code encoder | `rtl/path/tro_rx_*.v`, `tro_pc_encoder.v` | `dv/tb/datapath_loop`, `top_link` |
| Hard fast-path decoder with its soft hold and escalation port | `rtl/path/tro_hard_decoder.v`, `tro_hd_*.v` | `dv/tb/hard_decoder`, `datapath_loop`, `top_link` |
| Link receive: streamed store writes, flit check, receive window and NAK rule, pending blocks, piggybacked fields, the per-path event that restarts the silence timer | `rtl/path/tro_link_rx.v`, `tro_lrx_*.v` | `dv/tb/link_rx`, `top_link` |
| Link transmit: back-to-back frames with control fill, three payload buffers that read the next flit a block ahead, cut-through reads, replay reads, headers, CRC | `rtl/path/tro_link_tx.v`, `tro_ltx_*.v` | `top_link` |
| Replay buffer: 32 data entries in SRAM, 64-entry PSN window, merged ACK updates, generations, replay marks offered in round robin, timer, occupancy | `rtl/path/tro_replay_buffer.v`, `tro_rb_*.v` | `dv/tb/replay_buffer`, `top_link`, formal proofs |
| Escalation queue and soft flit check, which registers each decoder beat before its CRC and payload buffer, and keeps a flit only if its bundle ran from the slot grant to the commit | `rtl/core/tro_esc_queue.v`, `tro_soft_rx.v` | `dv/tb/esc_queue`, `top_link` (seeds 20 to 27, 80 and 81) |
| Soft decoder: four pipelined row SISO units, syndrome check, early stop | `rtl/core/tro_soft_decoder.v`, `tro_sd_*.v` | `dv/tb/soft_decoder`, `top_link` |
| Flit store: two bank groups, reorder windows, credits with reservations and shared credits that follow demand, in-order release, discards | `rtl/core/tro_flit_store.v`, `tro_fs_*.v` | `dv/tb/flit_store`, `top_link` (seed 98 for the credit loop at full load), formal proof |
| Switch scheduler with its backlog per output and VC, and multipath scheduler with registered room and the replay path chosen by state, health figure and round robin | `rtl/core/tro_switch_sched.v`, `tro_multipath_sched.v` | `top_link` (seeds 93 and 94 for the replay choice) |
| Path manager: power handshake, restart exchange, receive silence, bundle initialization and timeout, link-state word with its 8-bit change counter, health figure, DEGRADED, drain and park with leader and follower, consolidation and wake, clock gates of parked slices and idle soft decoders | `rtl/core/tro_path_manager.v`, `tro_pm_*.v` | `top_link` (seeds 40 to 47 for health and power, 82 to 87 for silence, link-state gaps and wakes, 95 to 97 for the restart exchange) |
| Top: eight path slices, every shared unit, the replay data bus | `rtl/top/` | `top_link` |
| APB register block with one wait state, configuration, status of every unit, counters and interrupts | `rtl/core/tro_csr*.v` | `dv/tb/csr`, `top_link` (seeds 60 to 66 and 88 to 92), header check in `dv/model/tests` |
| Reference model: component and product code checked by galois, CRC by zlib, frame layout, channel noise, float and bit-exact fixed-point soft decoders, the reliability map sweep | `dv/model/` | `dv/model/tests` (pytest) |
| Link-partner model with park, drain, leader and follower, receive health, receive silence, a wake on its own backlog and a PHY power-up time drawn per wake, checks of the credit bound and of missing records, memory-traffic sources, delivery scoreboard, fast-path monitor | `dv/bfm/` | `partner_loop`, `top_link` |
| Protocol models of the link messages, path power and the replay pipeline, each run to exhaustion | `model/` | `make model` |

The specification is `doc/interface.rst` (ports, lane format, code block, frame, link protocol, path states, soft decoding arithmetic, errors and the register map). `doc/units.rst` fixes the ports and timing between units, `doc/design_review.rst` holds the design review with the test that covers each case, `doc/protocol_models.rst` the protocol models and `doc/test_plan.rst` the test plan. Software sees the registers through `sw/tro_regs.h`.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Fast-path latency, last beat in to first beat out, no contention | at most 48 cycles | 42 cycles worst of 64 lone flits arriving at every beat of the output's block (mean 38.9) | `make test` (`top_link` seed 3) |
| Throughput, eight paths at line rate, uniform random traffic, raw BER 1e-5, no loss | at least 98% of payload capacity over 100,000 cycles | 98.95% over 100,000 cycles (77,069 flits of a capacity of 77,889, none lost), in the simulator on the RTL as committed; 98.17% over the bench's 10,000-cycle window | `make throughput`; `make test` (`top_link` seed 12) |
| Four-path bundles at full load: two bundles of four paths at line rate, both VCs, raw BER 1e-5, uniform and then in runs of up to 15 flits | no figure for one bundle; no loss, credits within the specification's limits | bundle 0 delivered 99.47% and bundle 1 99.88% of their payload capacity in the uniform window (99.68% together), 87.26% and 99.51% in the bursty one (93.38%), none lost, in the simulator on the committed RTL; at most 69 unused credits on one VC (bound 99 of the interface specification). The row of earlier rounds (98.96% uniform, 98.59% bursty) came from an older tree; the tree at the start of this round gave 93.43% bursty as well | `make test` (`top_link` seed 98) |
| Load moving between bundles: two bundles of four paths at line rate, raw BER 1e-5, one busy in both directions on both VCs and the other idle, then the reverse, then back | no figure for one bundle; no loss, credits within the specification's bound | the newly busy bundle delivered 96.56%, 97.03% and 97.80% of its payload capacity over the 4,000 cycles after each move in the simulator (96.53%, 97.40% and 97.91% in Verilator), against 99.50% and 99.88% for bundles 0 and 1 in the uniform window of seed 98 run in the simulator on the same tree; at most 47 unused credits on one VC (bound 99), 40 to 47 still held by a partner after its bundle fell idle and 17 by one that had not been busy, none lost | `make test` (`top_link` seeds 110 and 98) |
| Repeated losses on one path of a four-path bundle: three rounds of six of the block's flits and six of the partner's lost in a row, then 1,600 cycles of every block lost at the partner | no figure; every flit delivered once and in order, each lost flit within the replay wait bound of the test plan | 18 flits lost in bursts stored at the partner after at most 373 cycles (bound 3,628), 121 lost in the blackouts after at most 1,297 (bound 21,549) in the simulator, 416 and 1,346 in Verilator, replayed 47, 46 and 46 times on the other three paths, 3 replay timeouts and no DOWN on the lossy path, none lost | `make test` (`top_link` seed 112) |
| Bad path: one path of a two-path bundle at raw BER 1e-3 | under 10% of its bundle's flits within 20,000 cycles | 5.9% over cycles 10,000 to 20,000 in each noise direction; 10.5% to 10.6% over the whole 20,000 cycles, because the path carries half the flits for about 1,000 cycles before it turns DEGRADED | `make test` (`top_link` seeds 40, 41, 42) |
| Low load: four-path bundle at 25% load | at least two paths in standby within 20,000 cycles, woken on demand without loss | two paths parked at cycles 6,296 and 10,403, woken at 12,295 and 13,362 after the load rose, none lost | `make test` (`top_link` seed 43) |
| Soft decoder against the fixed-point model | bit-exact on 2,000 blocks | bit-exact on 2,000 noise blocks (raw BER 1e-3 to 5e-2) and 94 directed blocks, every output bit, outcome and half-iteration count | `make test` (`soft_decoder`) |
| Soft decoder cycles per block | 8 to load, at most 256 to decode, 8 to unload | 8, 32 per half-iteration, 8; at most 272 | `make test` (`soft_decoder`) |
| Hard decoder, last beat in to verdict | 22 cycles (budget) | 18 cycles, fixed | `make test` (`hard_decoder`) |
| Receive adapter latency | 3 cycles (budget) | 3 cycles | `make test` (`datapath_loop`) |
| Encoder latency | 2 cycles (budget) | 2 cycles | `make test` (`datapath_loop`) |
| Soft decoding accuracy: fixed-point FER over the FER of a float decoder on unquantised line values, 10,000 blocks where that FER is near 1e-2 | at most 1.5 | 1.18 (unquantised float 0.0114, fixed 0.0134, seed 3, raw BER 0.0318); against a float decoder on the same 3-bit inputs 0.64 | `make accuracy` |
| Flit store formal proof at 16 slots and a window of 4, with initialization and timeout inputs free | proved | slot range unbounded (`prove`); ownership, release once and in order, no release of a freed slot or of a window older than the bundle's last initialization or timeout, no duplicate, nothing lost, outcome table, progress within 8 cycles and the write grant deadline bounded at depth 14 (`bounded`, `make formal`) and 15 (`deep`, `make formal-deep`); the write grant deadline at nine writers bounded at depth 14 (`write`, `make formal`) | `make formal`, `make formal-deep` |
| Replay buffer formal proof at 4 data entries | proved | no loss (an entry freed only after an ACK of its own flit with a matching generation, or a flush), no duplicate replay, a marked flit requested within 14 cycles, a port's mark in the data entry within 3 cycles, a freed flit reported within 8, every flit taken recorded at the next PSN: bounded at depth 11 (`make formal`) and 12 (`make formal-deep`), not closed unbounded; depth 11 reaches the whole 3-cycle mark lag but not the 14-cycle bound. Replay offers: a marked entry offered after at most 3 offers of other entries, and within 10 cycles while every request is granted within 2, proved unbounded by PDR, each bound met exactly by the cover task in steps 12 and 15 from reset (`tro_replay_buffer_fair`, `make formal`) | `make formal`, `make formal-deep` |
| Protocol models | no deadlock, ownership, data and order hold | all four run to exhaustion with deadlock detection and a liveness property: 676,895, 291,380, 748,812 and 11,652 states in 73, 27, 71 and 1 seconds (the fourth added later; that run took 289, 101, 237 and 1 seconds under a heavier load) | `make model` |
| Mutants | 30 one-line faults, killed or waived with a reason | 28 killed and 2 survivors waived: M13 as equivalent (the slot's output bundle is written before it is read) and M35 as equivalent by reasoning, not by proof (a reset value that only shifts the receive adapter's word counter before lock); M03, M10, M15 and M16 left the table because their lines are gone, and M33 to M36 were drawn in their place | `make mutants` |
| Line and branch coverage | 90% each | lines 99.2% (4,520 of 4,556), branches 98.9% (1,487 of 1,504), over 132 Verilator runs of 16 benches, by unit below; 331 of 336 covergroup bins and cover properties hit, the other five listed in `dv/coverage_gaps` with their reasons | `make coverage` |

Coverage by unit, from the same `make coverage` run (files with no process, such as the CRC-32 cells, are not counted; see Known issues):

| Unit | Lines | Branches |
|---|---|---|
| Common cells | 92 of 92 (100.0%) | 54 of 54 (100.0%) |
| Receive adapter | 156 of 156 (100.0%) | 56 of 56 (100.0%) |
| Hard decoder | 282 of 282 (100.0%) | 132 of 132 (100.0%) |
| Product-code encoder | 52 of 52 (100.0%) | 24 of 24 (100.0%) |
| Link receive | 334 of 334 (100.0%) | 147 of 148 (99.3%) |
| Link transmit | 238 of 253 (94.1%) | 130 of 134 (97.0%) |
| Replay buffer | 373 of 373 (100.0%) | 130 of 130 (100.0%) |
| Escalation queue | 242 of 247 (98.0%) | 70 of 70 (100.0%) |
| Soft decoder | 437 of 439 (99.5%) | 136 of 136 (100.0%) |
| Soft flit check | 143 of 143 (100.0%) | 54 of 54 (100.0%) |
| Flit store | 615 of 625 (98.4%) | 174 of 174 (100.0%) |
| Switch scheduler | 291 of 291 (100.0%) | 70 of 70 (100.0%) |
| Multipath scheduler | 322 of 324 (99.4%) | 55 of 58 (94.8%) |
| Path manager | 567 of 569 (99.6%) | 151 of 160 (94.4%) |
| Register block | 243 of 243 (100.0%) | 74 of 74 (100.0%) |
| Top and path slice | 133 of 133 (100.0%) | 30 of 30 (100.0%) |

### Timing at 533 MHz

Setup slack is judged by synthesis's layout estimate at the slow corner, as `make synth` does, with the timing report's own slack beside it, and both must be positive. The whole block is synthesized at full size by `make synth`, unit `tro_top` (about 15 minutes and 8 GB here). On the RTL as committed it has 20 ps in the estimate and misses by 53.6 ps in the report (TNS -536.0 ps). The ten failing endpoints are the bits of one path's score in the multipath scheduler, and their path loses some 400 ps in its first two cells: path 7's score register, a flop of the smallest drive, feeds 24 loads at a slew of 331 ps, and the inverter after it 17 loads at 219 ps, which synthesis left unbuffered. The next endpoints have 4.6 ps (a replay buffer's entry count into its free report) and 10.1 ps. The runs of the previous round, on RTL that differed in a few units each time, ranged from 25.6 ps to -153.9 ps in the report, each time on another path through a few heavy nets, so runs of nearly the same RTL spread by more than the whole block's margin (design review LF-23). Hold at the fast corner is -21.5 ps before the clock tree, for layout to repair. The unit rows marked as changed come from `make synth` of each unit alone on the tree that carried its change; the other rows are from the previous round.

| Unit | Cells | Macros | Area (um2) | Setup slack, estimate | Setup slack, timing report |
|---|---|---|---|---|---|
| Whole block, full size | 3,367,560 | 432 | 860,532 | 20 ps | -53.6 ps, TNS -536.0 ps (ten bits of the multipath scheduler's score of path 3, from path 7's score through a flop and an inverter that drive 24 and 17 loads); 25.6 ps and 22.5 ps, TNS 0, in two runs of the previous round, and -48.9 ps at its end |
| Receive adapter (changed) | 20,515 | 32 | 11,971 | 93 ps | 235 ps |
| Hard decoder | 102,818 | 16 | 38,804 | 24 ps | 156 ps |
| Product-code encoder | 10,497 | 0 | 1,477 | 2 ps | 411 ps |
| Link receive (changed) | 40,565 | 0 | 6,010 | 29 ps | 90 ps |
| Link transmit (changed: the PSN after a flush) | 61,911 | 0 | 8,936 | 3 ps (8 ps before, on the same unchanged path from a store word into a payload buffer's CRC) | 141.0 ps (110.2 ps before) |
| Replay buffer (changed: the PSN after a flush) | 34,249 | 2 | 9,919 | 69 ps (53 ps before, 0 ps at the start of the round) | 110.0 ps (36.1 ps before, 10.9 ps at the start of the round) |
| Escalation queue (changed: a copy keeps the write port until it ends) | 22,367 | 8 | 15,312 | 29 ps (21 ps on the tree before; 49 ps in the previous round) | 38.9 ps (28.8 ps on the tree before; 85 ps in the previous round) |
| Soft decoder, one of two | 366,698 | 0 | 52,413 | 7 ps | 145 ps |
| Soft flit check (changed: beat register, reads enabled from flops; `make synth`, unit `tro_soft_rx`) | 32,258 | 0 | 4,923 | 64 ps (7 ps on the tree before) | 183 ps (219 ps on the tree before, the same input-to-output path to `m_commit_keep`) |
| Flit store (changed: idle limits and epoch counts restart at an initialization) | 219,906 | 24 | 96,341 | 4 ps (7 ps on the tree before) | 100.6 ps (25.4 ps on the tree before) |
| Switch scheduler (changed) | 79,029 | 0 | 10,519 | 49 ps (20 ps before the change) | 147.4 ps (44.6 ps before) |
| Multipath scheduler (changed) | 6,805 | 0 | 859 | 6 ps (15 ps before the change) | 55.6 ps (4.6 ps before) |
| Path manager (changed: link-state words as successor lists, `INIT_ACK` after the credit zeroing, a data flit ends answering) | 27,266 | 0 | 3,296 | 18 ps (12 ps at the start of the round) | 19.9 ps (15.1 ps at the start of the round) |
| Register block (changed) | 41,349 | 0 | 5,015 | 100 ps | 181 ps |

The 432 macros of the block are the deskew buffers (eight 128x64 register files for each of four lanes of eight paths, 256), the soft holds (sixteen 64x256 RAMs a path, 128), the flit store (24 of 256x256), the replay data (two 256x256 a path, 16) and the escalation queue (eight 64x256).

### Layout

`make pnr` lays the block out unit by unit, because the whole block is far past what one layout run takes; `doc/layout.rst` gives the flow, the constraints and the reasons. Each corner is timed in a timing mode of its own, so the port clock of the port delays follows that corner's clock tree; under the one port clock of earlier rounds, which spanned both corners, hold repair padded nearly every port path. The units below were laid out this round, each with `make build/pnr/UNIT.result` and `PNR_CORES=2`; `make pnr` runs every unit of `pnr/units.mk` and lists each with its result in `build/pnr/table.tsv`. A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are zero or more at both corners, and the routed netlist is proved equal to its RTL. The hard decoder, link receive, link transmit and the soft decoder take no size parameter and are laid out by their submodules, each at the parameters of its instance ("Units and sizes" in `doc/layout.rst`), and the first three also whole, for their own logic outside the submodules. Slack is in ps on the extracted wires; the cells after layout include the hold buffers (in brackets) and a buffer on every port.

| Unit | Size | Cells after synthesis | Cells after layout (hold buffers) | Macros | Area (um2), utilization | Setup slack WC, BC (ps) | Hold slack WC, BC (ps) | DRC | Proof | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| Single-port RAM wrapper | whole | 7,401 | 7,858 (47) | 0 | 1,147, 42% | 641.3, 964.1 | 63.2, 21.6 | 0 | equivalent | pass |
| RAM tile | whole | 1 | 637 (115) | 1 | 2,840, 26% | 957.1, 1000.0 | 54.5, 10.2 | 0 | equivalent | pass |
| 1R1W RAM wrapper | whole | 7,473 | 8,040 (46) | 0 | 1,155, 42% | 645.4, 958.5 | 44.1, 21.5 | 0 | equivalent | pass |
| Clock gate | whole | 3 | 8 (0) | 0 | 1, 2% | 199.1, 272.8 | 68.5, 41.3 | 0 | equivalent | pass |
| FIFO | whole | 529 | 622 (7) | 0 | 82, 46% | 525.3, 620.1 | 42.9, 16.1 | 0 | equivalent | pass |
| Round-robin arbiter | whole | 28 | 40 (1) | 0 | 4, 61% | 391.3, 556.1 | 37.2, 17.1 | 0 | equivalent | pass |
| CRC-32 data term | whole | 48 | 83 (0) | 0 | 8, 64% | 326.8, 526.8 | 52.1, 14.8 | 0 | equivalent | pass |
| CRC-32 state advance | whole | 58 | 122 (0) | 0 | 13, 67% | 308.6, 514.4 | 68.2, 22.8 | 0 | equivalent | pass |
| CRC-32 step | whole | 56 | 128 (0) | 0 | 15, 67% | 287.5, 507.5 | 68.5, 23.3 | 0 | equivalent | pass |
| Flit check | whole | 3,698 | 4,485 (149) | 0 | 642, 45% | 617.7, 950.9 | 27.6, 16.1 | 0 | equivalent | pass |
| Soft hold RAM | `WIDTH=2048 DEPTH=24` | 9 | 11,550 (7,162) | 8 | 13,391, 27% | 721.0, 788.4 | 12.0, 2.3 | 0 | equivalent | pass |
| Deskew RAM | `WIDTH=512 DEPTH=24` | 2,078 | 5,008 (1,171) | 8 | 2,757, 22% | 734.1, 972.9 | 10.9, 3.1 | 0 | equivalent | pass |
| Receive adapter | whole | 20,515 | 48,422 (18,811) | 32 | 14,402, 24% | 241.3, 477.8 | 33.2, 0.6 | 0 | equivalent | pass |
| Product-code encoder | whole | 10,497 | 12,503 (317) | 0 | 1,640, 45% | 539.2, 628.0 | 33.5, 9.4 | 0 | equivalent | pass |
| Escalation queue | whole | 22,367 | 45,915 (1,764) | 8 | 17,436, 28% | 103.9, 401.1 | 28.8, 8.8 | 0 | equivalent | pass |
| Register block | `PATHS=2 BUNDLES=1` | 10,913 | 12,245 (293) | 0 | 1,539, 44% | 371.3, 626.2 | 40.1, 10.8 | 0 | equivalent | pass |
| Hard decoder: row stage | whole | 15,403 | 18,889 (1,010) | 0 | 2,284, 46% | 468.5, 882.1 | 36.9, 12.1 | 0 | equivalent | pass |
| Hard decoder: engine | whole | 26,158 | 31,304 (1,115) | 0 | 3,825, 45% | 320.4, 797.8 | 26.6, 9.1 | 0 | equivalent | pass |
| Hard decoder: pass buffer | `SLOTS=2` | 32,264 | 36,962 (857) | 0 | 5,214, 44% | 724.6, 995.8 | 28.6, 12.4 | 0 | equivalent | pass |
| Hard decoder: escalation | whole | 14,838 | 35,484 (12,523) | 16 | 28,897, 13% | 298.0, 501.5 | 90.4, 9.9 | 0 | equivalent | pass |
| Hard decoder, whole | whole | 102,818 | 157,147 (35,070) | 16 | 43,904, 18% | 278.6, 475.4 | 67.1, 26.4 | 0 | equivalent | pass |
| Link receive: window | whole | 3,483 | 3,905 (71) | 0 | 488, 44% | 587.0, 649.0 | 40.2, 11.0 | 0 | equivalent | pass |
| Link receive: payload RAM | `WIDTH=512 DEPTH=6` | 12,868 | 14,999 (641) | 0 | 2,062, 44% | 649.1, 962.1 | 42.8, 10.4 | 0 | equivalent, x of the RTL as any value | pass |
| Link receive, whole | whole | 40,534 | 47,441 (1,683) | 0 | 6,581, 44% | 345.7, 554.3 | 45.7, 9.4 | 0 | equivalent, x of the RTL as any value | pass |
| Link transmit: frame buffer | whole | 9,546 | 16,630 (3,053) | 0 | 1,998, 35% | 898.3, 1083.9 | 42.3, 8.1 | 0 | equivalent | pass |
| Link transmit: word CRC term | `DATA_W=512` | 2,890 | 3,469 (0) | 0 | 489, 46% | 92.4, 417.5 | 173.0, 74.4 | 0 | equivalent | pass |
| Link transmit: fixed-field CRC term, port delays of the registers around it | `DATA_W=3168` | 27,218 | 35,635 (0) | 0 | 4,578, 47% | 214.2, 944.3 | 291.4, 120.3 | 0 | equivalent | pass |
| Link transmit: trailer CRC advance | `DATA_W=32` | 168 | 233 (0) | 0 | 31, 49% | 245.8, 483.8 | 104.2, 40.3 | 0 | equivalent | pass |
| Link transmit, whole | whole | 61,911 | 75,378 (1,823) | 0 | 9,992, 45% | 187.0, 444.0 | 31.2, 11.5 | 0 | equivalent, x of the RTL as any value | pass |
| Soft decoder: cross check | whole | 6,496 | 7,218 (0) | 0 | 934, 44% | 810.4, 1040.8 | 102.2, 48.0 | 0 | equivalent | pass |
| Soft decoder: SISO soft input | whole | 5,111 | 6,070 (0) | 0 | 643, 45% | 5.8, 361.2 | 69.5, 23.7 | 0 | equivalent | pass |
| Soft decoder: SISO least reliable | whole | 7,291 | 7,835 (33) | 0 | 1,024, 42% | 438.3, 866.1 | 53.9, 14.0 | 0 | equivalent | pass |
| Soft decoder: SISO candidates | whole | 12,179 | 14,996 (1,285) | 0 | 1,846, 46% | 631.6, 961.1 | 9.5, 9.0 | 0 | equivalent | pass |
| Soft decoder: SISO choice | whole | 11,837 | 13,153 (336) | 0 | 1,575, 43% | 549.1, 927.2 | 9.8, 9.8 | 0 | equivalent | pass |
| Soft decoder: SISO extrinsic | whole | 9,564 | 11,708 (475) | 0 | 1,372, 46% | 433.3, 865.4 | 10.6, 10.4 | 0 | equivalent | pass |
| Replay buffer | whole | 34,249 | 40,360 (1,711) | 2 | 10,535, 42% | 261.2, 500.3 | 31.3, 10.9 | 0 | equivalent | pass |
| Multipath scheduler | whole | 6,805 | 7,884 (132) | 0 | 948, 44% | 101.0, 410.7 | 11.7, 10.7 | 0 | equivalent | pass |
| Path manager | whole | 27,266 | 30,799 (718) | 0 | 3,472, 8% | 195.4, 442.5 | 36.8, 11.1 | 0 | equivalent | pass |
| Soft flit check | whole | 32,258 | 36,748 (738) | 0 | 5,315, 43% | 221.3, 475.6 | 27.7, 15.8 | 0 | equivalent, x of the RTL as any value | pass |
| Switch scheduler | `PATHS=2 BUNDLES=1 SLOTS=64` | 9,504 | 10,173 (126) | 0 | 1,430, 42% | 461.7, 627.8 | 19.4, 12.5 | 0 | equivalent, x of the RTL as any value | pass |
| Flit store | `PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32` | 23,463 | 40,595 (2,558) | 24 | 42,095, 41% | 354.2, 546.7 | 53.9, 13.6 | 0 | equivalent | pass |

The escalation queue, which had the worst hold padding, has 45,915 cells after layout where it had 77,260 under one port clock for both corners; 1,764 of them are hold buffers and most of the rest port buffers. Paths from an input straight to an output no longer have a minimum delay of their own. The soft hold RAM and the hard decoder's escalation still repair hold once more on the global routes, because the macros' 50 ps hold asks for buffers on every port bit that reaches them, and these two and the receive adapter aim hold repair 40 ps past zero, because the clock tree's spread, and with it the port clock's span, comes out otherwise on the extracted wires than on the estimates that repair sees. The fixed-field CRC term of link transmit sits alone between registers in link transmit, so its ports take a register's clock-to-output, setup and hold from the library instead of the unit port budget, which had left its XOR cone 40% of the period and failed it by 163.2 ps. The hard decoder's escalation passes at its second attempt, at 12% utilization after global routing overflowed at 25%, and the hard decoder whole takes its settings at 16% and passes at its second attempt, the first having been stopped by the machine running out of memory in detailed routing. Link receive's first run whole met timing but its proofs ended undecided, because of the payload RAMs' reads past their depth, and its second, proved with that x taken as any value, passes. Link transmit whole reads a fourth frame buffer as x through its 2-bit pointers and is proved the same way; with that x to be matched its proof ended undecided after 1,200 s.

Every unit in the table was laid out on the RTL as committed. The last changes touched the escalation queue (a copy keeps the write port until it ends), the flit store (idle limits and epoch counts restart at an initialization), the replay buffer and link transmit (the PSN a path goes on from after a flush), and the top (every escalation that a restart ends counts as an overflow), and the first four were laid out again on them, each with `make build/pnr/UNIT.result` and `PNR_CORES=2`, two to four at a time, in 3 to 9 minutes each. The top and the path slice lie outside every layout unit. The soft flit check and the switch scheduler at its reduced size read arrays past their ends, and are proved with the RTL's x there taken as any value, as link receive's payload RAM is (`doc/layout.rst`). Not laid out: the soft decoder whole (366,698 cells) with its array (155,834 cells of flops holding one code block, with no submodule and no size parameter) and the SISO unit whole, and the top, which is covered unit by unit.

### Equivalence

`make eq` synthesizes each unit of `syn/synth.mk` again and proves the netlist equal to its RTL, with the macros compared at their pins. It was run unit by unit with `make build/eq/UNIT.result`, and every unit but the whole block is proved equivalent: 26 units from the clock gate (3 cells, with the glitch rule off) to the soft decoder (375,541 cells, 243 s of proof and 8.5 GB). The four units whose RTL changed last were proved again on the RTL as committed: the escalation queue, the replay buffer, link transmit and the flit store (219,906 cells, 75 s of proof); the other rows are of RTL that has not changed since. The soft flit check, link receive and link transmit read arrays past their ends and are proved with that x taken as any value, as in layout. The whole block (`tro_top`) was not run, because the proof's memory grew from 2.7 GB at 103,000 cells to 8.5 GB at 376,000, far past this machine's 23 GB at 3.4 million cells.

### Netlist simulation

`make gls` runs benches on synthesized netlists from unknown register and RAM values, and checks that every control output is known once reset has ended and every field while its valid is high. The top bench runs its smoke test (seed 1) on the whole block's netlist, whose control outputs are `m_tx_valid`, `phy_pwr_req`, `s_apb_pready`, `s_apb_pslverr` and `irq`. The rows below were run this round with `make build/gls/BENCH/SEED.result`, the top one on the netlist of `make synth` (unit `tro_top`) of the RTL as committed, given as `GLS_NETLIST_tro_top`.

| Bench, seed | Netlists | Result | Build | Simulation | Memory |
|---|---|---|---|---|---|
| `hard_decoder` 1 | receive adapter, hard decoder | pass: 38,988 bench checks, 18,454 cycles after reset with no unknown control output, 3,096 adapter beats and 17,086 decoder transfers with known fields | about 1 s | 11 s in all | 363 MB |
| `hard_decoder` 2 | receive adapter, hard decoder | pass: 38,876 bench checks, 18,547 cycles after reset with no unknown control output, 3,096 adapter beats and 16,999 decoder transfers with known fields | | 16 s | 326 MB |
| `hard_decoder` 3 | receive adapter, hard decoder | pass: 38,533 bench checks, 18,368 cycles, 3,096 adapter beats and 16,864 decoder transfers with known fields | | 30 s | 326 MB |
| `datapath_loop` 1 | encoder, receive adapter, hard decoder | pass: 395,145 bench checks, 89,350 cycles after reset with no unknown control output, 85,948 encoder, 46,146 adapter and 56,840 decoder transfers with known fields | about 2 s | 32 s in all | 494 MB |
| `datapath_loop` 2 | encoder, receive adapter, hard decoder | pass: 395,472 bench checks, 89,426 cycles, 86,073 encoder, 46,160 adapter and 56,889 decoder transfers with known fields | | 47 s | 454 MB |
| `datapath_loop` 3 | encoder, receive adapter, hard decoder | pass: 394,794 bench checks, 89,280 cycles, 85,882 encoder, 46,134 adapter and 57,059 decoder transfers with known fields | | 57 s | 473 MB |
| `top_link` 1 | whole block, 3,367,560 cells and 432 macros | pass: 1,048 bench checks, every link up and the traffic delivered and checked by the scoreboard; 6,275 cycles after reset with no unknown control output, 11,717 transfers (`m_tx_valid` beats and APB reads) with known fields | | 96 s | not measured |

The datapath rows are from the previous round, whose encoder, receive adapter and hard decoder RTL has not changed since. The top row is from the netlist of the last full-size run, on the RTL as committed.

## Building and testing

CI runs `bash .ci/run`, which installs what it needs and then runs the test command:

```
make formal mutants lint test elab coverage
```

It prints one summary line for each of the six targets, the total and its own wall-clock time. The last run from a fresh clone is reported at the end of this section.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build and top, and Verible's format check of every RTL file; waivers with their reasons are in `scripts/lint_waivers.vlt` |
| `make test` | every bench on each seed of its `seeds` file, in the simulator with assertions and in Verilator, each from a random start state of every design module and macro model it compiles, with the plusargs of the bench's `test_plusargs` file (the top bench's mixed seeds run short); the reference model's pytest tests; and the soft pattern files of `dv/tests/cases`, made again by their generator and compared with the committed copies |
| `make elab` | synthesis reads every unit and the whole top and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their catching benches, each applied to a copy of `rtl/` and run in the simulator; a bench with a `mutant_seeds` file runs only those seeds, and every bench first passes unchanged; `MUTANT_IDS="M22 M23"` runs those rows alone |
| `make coverage` | line and branch coverage of the RTL, merged from the Verilator runs of `make test` (whose builds count coverage), per file and in total, with the exclusions of `dv/coverage_exclusions`; and every bin of every bench's covergroups, each hit on some seed or listed with its reason in `dv/coverage_gaps` |
| `make formal` | formal proofs of the FIFO, the arbiter, the flit store with its write arbiter and the replay buffer with its replay offers, with the cover tasks of the first three and of the replay offers |
| `make formal-deep` | the deeper bounded tasks of the flit store and the replay buffer (about 22 and 26 minutes) and the replay buffer's cover task (over 40 minutes), outside CI |
| `make regress` | the top bench's mixed random test at full length on the seeds of `dv/tb/top_link/regress_seeds` in both simulators, with results and coverage data in `build/regress` (outside CI) |
| `make throughput` | the top's throughput test over 100,000 cycles, in the simulator or with `THROUGHPUT_SIMULATOR=verilator` in Verilator (outside CI, about 15 minutes in the simulator) |
| `make model` | the Murphi protocol models, each to exhaustion (outside CI) |
| `make accuracy` | the soft decoding accuracy measurement (outside CI, several minutes on eight cores) |
| `make synth` | synthesis and timing of each unit and of the whole block at full size, at 533 MHz (outside CI) |
| `make eq` | each synthesized unit proved equal to its RTL (outside CI) |
| `make gls` | the datapath benches on their units' synthesized netlists and the top bench's smoke test on the whole block's netlist, from X, with every control output known after reset (outside CI, see the test plan) |
| `make pnr` | layout of each unit of `pnr/units.mk` through the stock OpenROAD flow on ASAP7, at 533 MHz and both corners, with the routed netlist proved equal to its RTL (outside CI, see `doc/layout.rst`) |

The top bench's Verilator build keeps the tasks of the bench, the link partners and the latency monitor out of line, verilates the soft decoders' line units once as a block of their own and splits long functions, so no single C++ file dominates it. Only the code that runs every cycle is compiled with -O1. A Verilator build compiles on `VERILATOR_BUILD_JOBS` cores, or on make's `JOBS` (every core by default). Failing cases that are known and listed in `dv/known_failures` are reported but do not fail `make test`. The flow tools, their versions and which step each runs are described in `tools/README.rst`.

The last run from a fresh clone, with an empty HOME, on eight cores, took 27 min 04 s of wall clock, against the aim of half an hour, on the RTL as committed, on a machine otherwise idle. It counted 734 checks passed and 0 failed (formal 12, mutants 30, lint 118, test 378, elab 24 and coverage 172), with the two listed `link_rx` seed 3 runs reported apart. Lines reached 99.2% and branches 98.9% over 132 Verilator runs of 16 benches. The run before it, on the same RTL, found that the replay buffer bench no longer built in Verilator and that the new escalation copy bench had no covergroup, both since mended.

The top bench's Verilator build needs about 7 minutes on eight free cores: about 4 minutes of verilation on one thread, then about 1,300 s of compile over eight jobs and the link. In CI it competes with the simulator runs, so CI starts every check at a lower priority and gives the Verilator builds theirs back, and the build took 5.7 minutes of wall clock in the last run. The mixed random seeds run a short window in `make test`, with every event and check of the full run, and at full length in `make regress`. In the simulator seed 100 ran 19,646 cycles in 165 s short and 32,086 cycles in 202 s at full length.

Python 3 with numpy, galois and pytest runs the reference model. The simulator, synthesis, Verilator, slang, Verible, SymbiYosys and rumur must be on `PATH`.

## Known issues

- Credits are kept per source bundle and VC, not per output, so an output that the random destinations keep saturated holds credits that the other output's flits could use. Two four-path bundles at full load (`top_link` seed 98) deliver 98.96% of their payload capacity together over the bench's window with uniform traffic, because each output is offered exactly its capacity on average: one output builds a backlog in the switch while the other is offered less than it can send, and bundle 1's output carried 97.9%. Over a 30,000-cycle window (`scripts/run_bench` with `RUN_PLUSARGS=+throughput_cycles=30000`, outside CI) bundle 0's backlog grew to about 250 flits, the partners were short of credits in 0.9% and 1.7% of their block times with bursty traffic, and bundle 1's output carried 98.5% (uniform) and 97.8% (bursty), every flit delivered. The same test leaves 38 to 48 unused credits a VC with the partner after the drain, because credits lent while the VC was busy stay with the partner; the interface specification's bound (Credits and BSNs) allows 99 for a four-path bundle, and the partner model checks it on every seed. On the committed RTL the bursty window of seed 98 gave bundle 0 only 87.26% (93.38% for both bundles), with partner 0 short of credits in 149 block times, so bursts across outputs cost more than the uniform figure shows; the cause was not studied further this round.
- Full-size timing is not closed. The whole block on the RTL as committed has 20 ps in synthesis's estimate but misses 533 MHz by 53.6 ps in the timing report (TNS -536.0 ps, `make synth`, unit `tro_top`), on one path's score in the multipath scheduler, driven from another path's score through a flop and an inverter with 24 and 17 loads that synthesis left unbuffered (design review LF-23). The best runs of the previous round met it with 25.6 ps and 22.5 ps (TNS 0), and each run since has shown a new worst path that had met the clock before, so the spread between runs is larger than the margin. This is the fourth round of full-size timing fixes (-275 ps, -205.3 ps, -52.9 ps and -48.9 ps at the ends of the earlier rounds), and the miss stays listed with the last figure and the best one. The multipath scheduler alone has 6 ps in the estimate and 55.6 ps in the report, short of the margin that the whole block needs. The whole block is also far past what one layout run takes and is laid out unit by unit, so no layout of the whole block confirms these figures. Hold is -21.5 ps at the fast corner before the clock tree.
- The unit port budget of layout is not consistent. The unit constraints (`syn/tro_unit.sdc`, layout flow document, Constraints and port budget) let every input arrive at 30% of the period and ask every output by 70%, so a unit's path from a register to an output may take 70% of the period and its neighbour's path from that input to a register 70% as well, 140% of the period together. A joined path that takes up to 1.4 periods passes both unit layouts, for example 1,000 ps on each side of a port with 273 ps of slack each, against 1,876 ps. Layout therefore does not time the paths between units. Only the whole block's synthesis times them, flat and before layout, and its last run misses by 53.6 ps in the timing report on a path inside the multipath scheduler, every path between units meeting the clock there (`make synth`, unit `tro_top`). Making the budgets add up to one period (outputs due by 30% of the period, when the inputs arrive, or a budget per interface) would change the constraints of every unit, and each of the 41 layout units would have to be laid out again and its ports' logic fitted to the tighter side, which was not done this round.
- The path manager alone has 18 ps of setup slack in synthesis's layout estimate and 19.9 ps in its timing report (`make build/synth/tro_path_manager.result`), against the margin of 25 ps in both that we aim for, because the whole block comes out slower than its units. It had 2 ps and 1.6 ps before a data flit was made to end answering, 7 ps and 32.3 ps on the same machine before `INIT_ACK` was made to wait for the credit zeroing, and 12 ps and 15.1 ps before the link-state words were applied as successor lists. The worst paths did not move: they run from the received link-state words (`ls_word`) into the partner view and the newest counter, and none passes through the new logic. Synthesis aims at the clock period and stops adding speed once the estimate meets it, and the unit's nearest paths start at ports that the unit constraints let arrive at 30% of the period (the received link-state words, the configuration and the health events). Three other forms of the `INIT_ACK` change gave 0 to 18 ps in the estimate and -13.7 to 9.7 ps in the timing report, two of them negative there, and the third let `INIT_ACK` through in the cycle of a timeout's flush. Earlier runs on slightly different RTL gave 0 to 15 ps and -13.4 to 32.3 ps, so these figures move by some 20 ps with small edits anywhere in the unit.
- The flit store's timing report moves by far more than its logic changes. Five forms of the change that restarts the idle limits and epoch counts at an initialization, equal in function at full size, gave 4 to 30 ps in synthesis's estimate and -117.4 to 100.6 ps in the timing report (`make build/synth/tro_flit_store.result`), four of them negative there, on paths that do not pass through the changed logic: into the slot table's candidate address, the sweep and the reorder lookahead. In the first form the worst path runs through a net of 132 loads with a slew of 451 ps, which the timing report does not repair. The committed form has 4 ps and 100.6 ps.
- The multipath scheduler alone meets the clock by 6 ps in synthesis's layout estimate (55.6 ps in the timing report, `make synth`, unit `tro_multipath_sched`), short of the 25 ps aimed for in both as margin for the whole block, which comes out slower than its units. Its latest paths by the estimate run from an input straight to an output (`m_desc_ready` or `s_replay_req` to `m_desc`) and from the path map into the registered replay targets. Synthesis builds a unit just fast enough and trades the rest of the period for area, so shorter logic on these paths came back as smaller cells: the due register, the round from registers and the offer data in bus order took the report from 4.6 ps to 55.6 ps, but the estimate stayed between 1 and 15 ps in every build we tried. Built with synthesis aiming at 97% of the period, a trial outside the flow, the same RTL had 65 ps in the estimate and 88.7 ps in the report for 0.9% more area. We left the aim of the flow alone, because it applies to every unit.
- The bad-path share is under 10% once the path is DEGRADED (5.9% over cycles 10,000 to 20,000) but 10.5% to 10.6% over the whole 20,000 cycles, because the path carries half the flits until its health figure crosses the threshold. The requirement can be read either way; we measure the share after the first 10,000 cycles.
- The partner model's check of missing records learns a path's state at the block from its power request. It skips the first 400 cycles after a path powers down, because flits built before that can still arrive, and it cannot see the accept of a woken path, only that a request of the record's epoch was sent in time. Its credit check reads the partner's own count (credit limit less next BSN), which is at most the store's, so a breach that never reaches the partner is not seen.
- A replay timeout also closes the PSN entries of flits that link transmit has taken and not yet sent. If a bundle initialization or timeout then drops such a flit, the path goes on from `PSN_LOW`, past the PSN that its control flits showed as next, because `PSN_LOW` must never move back (interface specification, Bundle initialization exchange). The partner's window passes the skipped PSNs through `PSN_LOW`, so nothing is NAKed or lost, but link transmit's checker (`a_psn_line`) would fail there. This case was found by reasoning, and no test reaches it.
- The link-partner model's check of an ACK base beyond the next PSN ignores a base that a late record can still carry (one within the PSN_LOW values of the last 384 to 512 cycles), so it catches less than it could.
- The path manager's ACK event for ending a run of replay timeouts is an approximation: an acknowledgment carried only in the map bits does not count, and late records on other paths can give an extra event for about 240 cycles after real progress.
- A follower that applies a park intent while its own load is high answers up, and when its load falls later it does not drain, because the leader's word is unchanged and applying an equal word changes nothing. The leader then cancels after `DRAIN_LIMIT` and tries again. The closure tests wait for two quiet load windows before they withhold words for this reason.
- Link receive's two frame buffers rely on the store's write grant deadline (a request raised by seven cycles after the writer's grant is granted by nine cycles after that grant, and any other within nine cycles of its request, in the unit interfaces) and on the PHY's bound on bursts (any k+1 consecutive blocks of a path span at least 9k-8 cycles, in the interface specification). The store used to serve writers round robin, which broke the deadline (design review, LF-9), and now serves them earliest deadline first. The flit store checker asserts the deadline for every writer, at the top as well, and the flit store proof checks it bounded, to depth 14 in the store with three writers (15 in `make formal-deep`) and in the write arbiter alone with nine; PDR did not close it in 20 minutes at nine writers. The deadline holds only while the store has a free slot, which the slot per writer outside the credit pool gives by the credit rule and no proof covers. With the change the store synthesizes with 15 ps of setup slack in the estimate and 9.3 ps in the timing report (`make build/synth/tro_flit_store.result`), against 22 ps and 13.5 ps for the round robin on the same machine, and its worst estimated path now runs from a write request through the write start into a reader's busy count. At the layout size it now passes layout with 328.3 ps of setup slack at the slow corner (`make build/pnr/tro_flit_store.result`). A grant nine cycles after every request, which the deadline does not allow, would overrun the buffers at the fifth back-to-back frame (`link_rx` seed 3, listed in `dv/known_failures`). The top bench sends blocks at the line rate, not faster.
- The soft-path tests run at the line rate of 77.9% valid beats. With every beat valid, far above the PHY's rate, all 16 escalations of the overflow test overflowed. The soft patterns in `dv/tests/cases` were checked against the model on the model's random frames, not on the bench's frames; the block's counters confirm each outcome at run time.
- `SOFT_STATUS.HALF_ITERATIONS` reads 0 after a block whose syndromes were all zero on arrival, where the register map gives 1 to 8. The hard decoder never escalates such a block, so this is not reachable at the ports.
- The protocol models run to exhaustion only at small sizes (two new flits, one loss and one path down in the message model, one park in the power model, PSNs modulo 3 in the replay pipeline), and they order the link-state word changes more strictly than the specification does (see the protocol models document). None of them checks bounded progress, and the message model counts the change counter modulo 4.
- The formal proofs are bounded except the FIFO's, the arbiter's, the flit store's slot range and the replay buffer's offer proof. The flit store proof drives initialization and timeouts freely but has one bundle, so an input for a flit's output bundle is always one for its input bundle too, and a waiting release meeting only its output's pulse is left to the checker in simulation. It does not cover unrouted flits or a writer that asks again before its commit is done, and the store cannot run out of slots within its depth. With the inputs free each step of the proof costs about three times as much, so `make formal-deep` now takes every property to depth 15 where it took the outcome table and progress to 24 with the inputs tied low. The replay buffer proof assumes that no flit is sent in the first three cycles after a restart (the window ignores a send in the first two, which the restart exchange keeps out of reach at the top), and its request bound of 14 cycles is not reached within its depth of 11, because the earliest mark lands in step 6. The bound is split: the lag from a mark at the ports to the mark in the data entry (3 cycles) is reached in full at that depth, and the wait from there to the request (3 offers of other entries, 10 cycles) is proved without a depth on the buffer's own marks, read from its registers. The 14-cycle property itself stays bounded and close to vacuous in the proof, and simulation checks it as well. The offer proof drives no ACK records and reads the marks from the data entries, so marks by NAK reach it only through the bounded task's mark lag. The replay buffer's checker bounds the report of a free caused by another path's ACK event, but not of one caused by a local ACK.
- The fairness of replay offers is shown in the replay buffer's own bench (`replay_buffer` seed 8) and proof, not at the top. `top_link` seed 112 checks every lost flit's replay wait against a bound from the specification and passes, but on one lossy path entries are marked at most once a round trip or in one batch at a timer expiry, and the other paths drain them faster, so no top test shows the starvation that the earlier lowest-first order allowed. Its bounds take the specification's 240-cycle flights, far longer than the bench's lines, so they would catch only a wait of thousands of cycles. A replay waits to wake a second parked path while another path of its bundle is WAKING, which can delay it by up to the wake timeout if that path never comes up.
- The replay buffer is built and tested at 4 entries alone. Inside `tro_path` its entry width stays at 5 bits, which the reduced top sizes of layout have not been built with.
- Under heavy machine load (a load average of 35 to 75 on eight cores) the simulator sometimes reports an internal fault of its optimizer, starts the run again at a lower optimization level and then either passes the bench's wall-clock limit or stops because the new start printed other output than the first. It was not seen at a load average under 20, where the same seeds pass.
- The top bench's Verilator build verilates the soft decoders' line unit as a block of its own, and Verilator's generated makefile names that block's two outputs as two targets of one rule, so a parallel build can verilate it twice at once. One build of this round, on two cores, failed when a compile read a header that the second run was writing, and passed when started again. The fresh-clone CI runs built it without that fault; a CI run that meets it fails every Verilator seed of the top bench.
- Soft decoding accuracy assumes the PHY's reliability map of the interface specification (r = min(7, floor(6·abs(y)))), chosen by a sweep on the model (`dv/model/README.rst`). A PHY with another map keeps the decoders working but not this figure.
- The write-mask polarity of the 1R1W SRAM macro is not given by its Liberty or LEF. The RAM wrapper and its simulation model assume that a one writes the bit. If that is wrong, no 1R1W write lands in silicon.
- The receive adapter keeps two open marker candidates per lane while it searches, so three or more marker-like words within one marker period can delay lock by one period.
- The SRAM macro shapes fit poorly, and we kept them. Each lane's deskew buffer needs a write and a read of a 512-bit word every cycle, which only the 1R1W register file gives, and its 64-bit width sets eight macros a lane whatever the depth, so 24 of 128 words are used. The soft hold is split into two banks so that an escalation copy can read one bank while arrivals write the other, and the 64-word RAM is the shallowest single-port shape, so 24 of 64 words are used. One bank of 48 words would use 75% of eight macros but would leave the copy only the gaps between arriving blocks.
- CI met its aim of half an hour in its last run (27 min 04 s from a fresh clone on eight cores, on an idle machine), but it took 47 to 55 minutes in earlier runs on a machine shared with layouts and simulations, so the aim holds only on a machine of its own. The simulator runs of the top bench's 73 seeds and the top mutants fill most of it. The limits on a run's wall clock are generous because of such sharing (40 minutes a test run, 30 minutes a lint), and the benches' cycle watchdogs end a hang.
- The top's RTL file holds about 880 lines of logic, above the house limit of about 600, nearly all of them port connections of the slices and shared units.
- Verilator counts only statements inside processes, so continuous assignments (the CRC and syndrome XOR trees, and `tro_crc32_*` and `tro_ram_sp_tile`, which have no process) are not measured by `make coverage`; the `common_crc32` and `common_flit_check` benches and the top bench exercise them.
- The restart exchange takes `RESTART_ACK` only from a control flit whose record for the path carries the new epoch, and an end asks again when the partner restarts after answering (interface specification, Restart exchange; `top_link` seeds 96 and 97, and the restart exchange model of `make model`). An answer two restarts old would carry a matching epoch again; the hold-off and silence limits rule that out by reasoning, and no test reaches it. The link-partner model has no hold-off after DOWN and no wake timeout, and keeps its transmit stream across a DOWN, so the bench reaches the case of seed 97 more easily than a real partner would. Seed 96 lifts the partner's silence limit above the range of `SILENCE_LIMIT` to stand in for flights longer than the bench's lines. From reading the RTL, an end that accepts a request of the other epoch while WAKING does not clear its receive window again, which should be harmless because nothing marks the window while WAKING; no test checks it. An up end that answers because another path's link-state word shows `RESTART` is neither modelled nor tested. A review of the change on paper (design review, LF-3) found that a partner that restarts twice while the end waits for its `RESTART` clear, with the end hearing nothing of the middle exchange, leaves the partner WAKING until `DOWN_TIMEOUTS` at the end or `WAKE_TIMEOUT` at the partner; it needs twice `RESTART_HOLDOFF` plus the power-ups to stay below `SILENCE_LIMIT`, which the defaults (1,024 and 512) rule out, and it has no fix. `top_link` seed 99 drives it with `RESTART_HOLDOFF` at 260 and `SILENCE_LIMIT` at 1,023, standing in for long flights by muting the line into the block for 573 cycles: the partner stays WAKING for about 5,050 cycles until the block's fourth replay timeout takes the path DOWN, after which both ends come up and every flit is delivered once and in order. The partner model has no `WAKE_TIMEOUT`, so the other ending is not shown. Writing that test found that the link-partner model took `RESTART_ACK` only from a flit of an epoch it had accepted, which the specification does not ask and which had kept the case out of reach; it now takes the answer from any control flit of the path. The same review found that the specification's rule for a missing record leaves out a path in STANDBY (LF-4), which the unit interfaces cover.
- The flit store takes a waiting release off its port from an initialization or timeout input until the table's pulse, and discards it only with an initialization of its own input bundle (Unit interfaces, Flit store). The flit store's formal proof covers the hold and the discard with both inputs free at one bundle, and the checker in simulation at four (`a_release_fresh`, `a_handshake_live`), and the switch scheduler's checker assumes the plain stream rule on that port, which holds at the top only because the switch is always ready there.
- Layout does not cover the soft decoder's own logic. The soft decoder takes no size parameter and is laid out by its submodules and the stages of its SISO unit, so `make pnr` does not cover the logic outside them nor its array (155,834 cells of flops with no submodule and no size parameter), which it lists as skipped. Laying it out would need the submodules as placed blocks with abstracts, which this flow does not build, or one run of 366,698 cells. The hard decoder (102,818 cells), link transmit (61,965) and link receive (40,534) are laid out whole as well as by their submodules, past the 40,000 cells of one piece that the requirements name for a whole block, because their own logic cannot be laid out apart from their submodules. Until this round `make pnr` itself ran only the 22 units listed before the submodule lists of `pnr/units.mk` and left the submodules out, because the list was expanded where it was defined; the rows above were run one by one. It now runs all 41, and the whole `make pnr` has not been run in one go. Hold repair runs on estimated wires, and on the extracted wires of the final report the clock tree's spread, and with it the span of the port clock, comes out otherwise, by up to some 25 ps: the receive adapter, the soft hold RAM and the hard decoder's escalation aim hold 40 ps past zero to cover that, which costs hold buffers (18,811 of the receive adapter's 48,422 cells, where 25 ps needed 14,369 and fell 0.2 ps short), and the stock flow has no hold repair on the routed wires. The clock gate's equivalence proof runs with the glitch rule off. The soft flit check, link receive and its payload RAM, link transmit, and the switch scheduler at its reduced size are proved with the RTL's x of reads past an array taken as any value, in `make pnr` and, for the first three, in `make eq`, so the proof says nothing of what the netlist gives there; that the soft flit check and link receive never read words 6 and 7 of their payload buffers after the reset is asserted in simulation only, that link transmit's buffer pointers never reach 3 rests on reading its RTL, and the switch scheduler reads past its arrays only for slots and bundles that its reduced size does not have. That setting covers every x of the unit's RTL, and in these units the reads past an array are the only ones the proofs reported.
- At gate level the top bench checks the block only at its ports and through its scoreboard. The top checker is left out because it reads signals inside the block, the unit checkers and the soft commit monitors have no module of a flat netlist to bind to, and closure tests 8 and 9 (seeds 96 and 97) are compiled out by `TRO_GATE_LEVEL`. Before this round the gate-level runner kept the receive adapter's checker in the adapter's netlist run, although its bind connects four internal registers that the netlist does not have. It now leaves out every checker whose bind names anything but the netlist's ports. Every seed of the datapath benches and the top bench's seed 1 were run at gate level, each with its own `make build/gls/BENCH/SEED.result`, not as one `make gls`. Two limits of a gate-level run from X come from the whole block's synthesis log and were not tested. Synthesis made 1,373 register bits constants, taking any that no reset sets to power up with that value, so such bits never start unknown in the netlist. It also reports reads that can pass the end of an array (in link transmit's frame buffers and in the 1R1W RAM wrapper's six-word flop form), where the RTL gives X and the netlist any value.
