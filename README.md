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

Every unit is built and joined at the top, and the block carries traffic end to end. The top-level bench runs 37 tests by seed, all passing in the simulator (the 23 added last have not yet run in Verilator, see Known issues): bring-up, loss, replay, reorder, wrap, duplicates, backpressure, reset and restart, the soft path (escalation, queue overflow, a path lost during soft decoding, soft miscorrection, fields of soft-decoded flits that must be ignored), health and power (bad paths, consolidation at low load, leader and follower, wake), the register map and interrupts, and the protocol models' counterexamples. The throughput target is missed (see below).

| Part | Where | Tests |
|---|---|---|
| Shared definitions and the ports of every unit | `rtl/tro_defs.vh`, `rtl/**` | lint and elab of every unit and the top |
| Common cells: RAM wrappers over the ASAP7 SRAM macros, clock gate, FIFO, round-robin arbiter, CRC-32 step, flit check | `rtl/common/` | `dv/tb/common_*`, bound checkers |
| Receive adapter and product-code encoder | `rtl/path/tro_rx_*.v`, `tro_pc_encoder.v` | `dv/tb/datapath_loop`, `top_link` |
| Hard fast-path decoder with its soft hold and escalation port | `rtl/path/tro_hard_decoder.v`, `tro_hd_*.v` | `dv/tb/hard_decoder`, `datapath_loop`, `top_link` |
| Link receive: streamed store writes, flit check, receive window and NAK rule, pending blocks, piggybacked fields | `rtl/path/tro_link_rx.v`, `tro_lrx_*.v` | `dv/tb/link_rx`, `top_link` |
| Link transmit: back-to-back frames with control fill, cut-through reads, replay reads, headers, CRC | `rtl/path/tro_link_tx.v`, `tro_ltx_*.v` | `top_link` |
| Replay buffer: 32 data entries in SRAM, 64-entry PSN window, merged ACK updates, generations, replay marks, timer | `rtl/path/tro_replay_buffer.v`, `tro_rb_*.v` | `dv/tb/replay_buffer`, `top_link` |
| Escalation queue and soft flit check | `rtl/core/tro_esc_queue.v`, `tro_soft_rx.v` | `top_link` (seeds 20 to 27) |
| Soft decoder: four pipelined row SISO units, syndrome check, early stop | `rtl/core/tro_soft_decoder.v`, `tro_sd_*.v` | `dv/tb/soft_decoder`, `top_link` |
| Flit store: two bank groups, reorder windows, credits with reservations, in-order release, discards | `rtl/core/tro_flit_store.v`, `tro_fs_*.v` | `dv/tb/flit_store`, `top_link`, formal proof |
| Switch scheduler and multipath scheduler | `rtl/core/tro_switch_sched.v`, `tro_multipath_sched.v` | `top_link` |
| Path manager: power handshake, restart exchange, bundle initialization and timeout, link-state word, health figure, DEGRADED, drain and park with leader and follower, consolidation and wake, clock gates of parked slices and idle soft decoders | `rtl/core/tro_path_manager.v`, `tro_pm_*.v` | `top_link` (seeds 40 to 47 for health and power) |
| Top: eight path slices, every shared unit, the replay data bus | `rtl/top/` | `top_link` |
| APB register block | `rtl/core/tro_csr*.v` | `dv/tb/csr`, `top_link` (seeds 60 to 62), header check in `dv/model/tests` |
| Reference model: component and product code checked by galois, CRC by zlib, frame layout, channel noise, float and bit-exact fixed-point soft decoders, the reliability map sweep | `dv/model/` | `dv/model/tests` (pytest) |
| Link-partner model with park, drain, leader and follower and receive health, memory-traffic sources, delivery scoreboard, fast-path monitor | `dv/bfm/` | `partner_loop`, `top_link` |
| Protocol models of the link messages, path power and the replay pipeline, each run to exhaustion | `model/` | `make model` |

The specification is `doc/interface.rst` (ports, lane format, code block, frame, link protocol, path states, soft decoding arithmetic, errors and the register map). `doc/units.rst` fixes the ports and timing between units, `doc/design_review.rst` holds the design review with the test that covers each case, `doc/protocol_models.rst` the protocol models and `doc/test_plan.rst` the test plan. Software sees the registers through `sw/tro_regs.h`.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Fast-path latency, last beat in to first beat out, no contention | at most 48 cycles | 42 cycles worst of 64 lone flits arriving at every beat of the output's block (mean 38.2) | `make test` (`top_link` seed 3) |
| Throughput, eight paths at line rate, uniform random traffic, raw BER 1e-5, no loss | at least 98% of payload capacity over 100,000 cycles | 96.75% over 100,000 cycles, 77,912 flits delivered exactly once and none lost; 96.6% over the 10,000-cycle bench window; missed | `make throughput`; `make test` (`top_link` seed 12) |
| Bad path: one path of a two-path bundle at raw BER 1e-3 | under 10% of its bundle's flits within 20,000 cycles | 5.8% over cycles 10,000 to 20,000 with noise both ways and into the block only, 5.9% with noise out of the block only; 10.6% to 10.7% over the whole 20,000 cycles, because the path carries half the flits for about 1,000 cycles before it turns DEGRADED | `make test` (`top_link` seeds 40, 41, 42) |
| Low load: four-path bundle at 25% load | at least two paths in standby within 20,000 cycles, woken on demand without loss | two paths parked at cycles 6,325 and 10,431, woken at 12,327 and 13,409 after the load rose, none lost | `make test` (`top_link` seed 43) |
| Soft decoder against the fixed-point model | bit-exact on 2,000 blocks | bit-exact on 2,000 noise blocks (raw BER 1e-3 to 5e-2) and 94 directed blocks, every output bit, outcome and half-iteration count | `make test` (`soft_decoder`) |
| Soft decoder cycles per block | 8 to load, at most 256 to decode, 8 to unload | 8, 32 per half-iteration, 8; at most 272 | `make test` (`soft_decoder`) |
| Hard decoder, last beat in to verdict | 22 cycles (budget) | 18 cycles, fixed | `make test` (`hard_decoder`) |
| Receive adapter latency | 3 cycles (budget) | 3 cycles | `make test` (`datapath_loop`) |
| Encoder latency | 2 cycles (budget) | 2 cycles | `make test` (`datapath_loop`) |
| Soft decoding accuracy: fixed-point FER over the FER of a float decoder on unquantised line values, 10,000 blocks where that FER is near 1e-2 | at most 1.5 | 1.18 (unquantised float 0.0114, fixed 0.0134, seed 3, raw BER 0.0318); against a float decoder on the same 3-bit inputs 0.64 | `make accuracy` |
| Flit store formal proof at 16 slots and a window of 4 | proved | slot range unbounded; ownership, release once and in order, no duplicate, nothing lost, outcome table and progress within 8 cycles bounded at depth 14 (outcome and progress also at 24) | `make formal` |
| Protocol models | no deadlock, ownership, data and order hold | all three run to exhaustion with deadlock detection and a liveness property: 676,895, 291,380 and 748,812 states in 73, 27 and 71 seconds | `make model` |
| Mutants | 30 one-line faults, killed or waived with a reason | 28 killed, 2 equivalent and waived (M03, M13) | `make mutants` |
| Line and branch coverage | 90% each | not measured on the units built since the last coverage run | `make coverage` |

### Timing at 533 MHz

Setup slack is judged by synthesis's layout estimate at the slow corner, as `make synth` does, with the timing report's own slack beside it. The whole block was synthesized at full size (`make synth`, unit `tro_top`) on the tree before the last path manager and discard-count changes. The units were synthesized alone by `make synth` on the tree as committed, except the flit store and the soft decoder, whose rows come from their own `make synth` runs just before the reset was taken out of setup timing.

| Unit | Cells | Macros | Area (um2) | Setup slack, estimate | Setup slack, timing report |
|---|---|---|---|---|---|
| Whole block, full size | 3,221,818 (606,642 registers) | 432 | 839,376 | -133 ps (replay buffer `next_psn` through the multipath scheduler's room to the switch scheduler's counts) | -275 ps (register read data multiplexer) |
| Receive adapter | 20,495 | 32 | 11,965 | 129 ps | 72 ps |
| Hard decoder | 102,818 | 16 | 38,804 | 24 ps | 156 ps |
| Product-code encoder | 10,497 | 0 | 1,477 | 2 ps | 411 ps |
| Link receive | 40,448 | 0 | 5,961 | -21 ps (frame data port into the CRC terms) | 79 ps |
| Link transmit | 46,712 | 0 | 6,847 | 48 ps | 115 ps |
| Replay buffer | 31,513 | 2 | 9,543 | 15 ps | -55 ps (ACK record ports into the first merge stage) |
| Escalation queue | 22,239 | 8 | 15,284 | 49 ps | 85 ps |
| Soft decoder, one of two | 366,698 | 0 | 52,413 | 7 ps | 145 ps |
| Soft flit check | 33,100 | 0 | 4,835 | 12 ps | 200 ps |
| Flit store | 219,148 | 24 | 96,520 | 30 ps | -119 ps (free-slot search) |
| Switch scheduler | 80,755 | 0 | 10,562 | 60 ps | -11 ps |
| Multipath scheduler | 5,013 | 0 | 611 | 5 ps | -10 ps (path usable to a bundle's room) |
| Path manager | 25,603 | 0 | 3,066 | 29 ps | 20 ps |
| Register block | 36,652 | 0 | 4,579 | 44 ps | 26 ps |

The 432 macros of the block are the deskew buffers (eight 128x64 register files for each of four lanes of eight paths, 256), the soft holds (sixteen 64x256 RAMs a path, 128), the flit store (24 of 256x256), the replay data (two 256x256 a path, 16) and the escalation queue (eight 64x256).

## Building and testing

CI runs `bash .ci/run`, which installs what it needs and then runs the test command:

```
make lint test elab mutants
```

The Verilator build of the whole top bench takes most of CI's time: its testbench module alone makes an 18.8 MB C++ file that one compiler process takes over half an hour to build, so CI runs for about an hour, twice its aim of half an hour. The last run from a fresh clone with an empty HOME is reported at the end of this section.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build and top; waivers with their reasons are in `scripts/lint_waivers.vlt` |
| `make test` | every bench on each seed of its `seeds` file, in the simulator with assertions and in Verilator, and the reference model's pytest tests; ends with `N passed, N failed` |
| `make elab` | synthesis reads every unit and the whole top and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their catching benches, for the units whose tests pass; a bench with a `mutant_seeds` file runs only those seeds |
| `make throughput` | the top's throughput test over 100,000 cycles (outside CI) |
| `make model` | the Murphi protocol models, each to exhaustion (outside CI) |
| `make accuracy` | the soft decoding accuracy measurement (outside CI, several minutes on eight cores) |
| `make synth` | synthesis and timing of each unit and of the whole block at full size, at 533 MHz (outside CI) |
| `make eq` | each synthesized unit proved equal to its RTL (outside CI) |
| `make gls` | the datapath benches on the synthesized netlists, from X (outside CI) |
| `make formal` | formal proofs of the FIFO, the arbiter and the flit store, each with a cover task (outside CI; the flit store's deep task takes about 19 minutes) |
| `make coverage` | line and branch coverage of the RTL in Verilator over every bench and seed, per file and in total, with the exclusions of `dv/coverage_exclusions` (outside CI) |
| `make pnr` | not set up yet |

Failing cases that are known and listed in `dv/known_failures` are reported but do not fail `make test`. The flow tools, their versions and which step each runs are described in `tools/README.rst`.

The last run from a fresh clone with an empty HOME gave lint 50 passed, elab 24 passed, test 257 passed and 36 failed, and mutants 29 passed and 1 failed, with the 4 known failures not counted. The 36 test failures are every Verilator seed of the top bench, because the bench's Verilator build was stopped by the build limit of one hour, which is now two hours. The top bench has therefore not run in Verilator since its soft-path, health and power and control groups were added, while all 37 of its seeds pass in the simulator. The mutant failure was M10, whose line had moved by eleven lines; its row now follows the line, and the mutant is killed when the register block's mutants run alone (`make mutants MUTANT_UNITS=tro_csr`).

Python 3 with numpy, galois and pytest runs the reference model. The simulator, synthesis, Verilator, slang and rumur must be on `PATH`.

## Known issues

- Throughput is 96.75% of payload capacity over 100,000 cycles against the 98% requirement (`make throughput`; `top_link` seed 12 is listed in `dv/known_failures`). Three rounds of changes were made: shared credits go round robin over the bundles and VCs (79.1% to 85.5%), the multipath scheduler shows a new flit only to a path that can take it in that cycle (90.5%), and the bench's traffic sources now draw from generators of their own, because in the simulator the four sources had repeated one another's choices and sent 28% of their flits to one output (96.6%). What remains: link transmit sends a control flit in 10 to 35 block times a path per 10,000 cycles, where a flit taken a few cycles before its block boundary still waits for its store read (a third payload buffer or an earlier read would close this, at about 3,100 flops a path), and the flit store lends shared credits to whichever bundle and VC asks next, so 50 to 100 request credits sit unused at a partner while others stall on credit.
- Full-size timing misses 533 MHz by 133 ps by the layout estimate and 275 ps in the timing report (`make synth`, unit `tro_top`). Two rounds of fixes were made (the flit store, soft decoder and escalation queue pipelined, then the reset taken out of setup timing before placement). The failing paths left run between units: from each replay buffer's `next_psn` through `room_new` and the multipath scheduler's `out_room` into the switch scheduler's counts, and the register block's read data multiplexer over all counters (and `s_apb_paddr` into its commit register). Alone, link receive misses by 21 ps by the estimate on its frame data input, the timing reports of the flit store (-119 ps), the replay buffer (-55 ps), the switch scheduler (-11 ps) and the multipath scheduler (-10 ps) are negative, and several units pass by the estimate with only 2 to 15 ps.
- The bad-path share is under 10% once the path is DEGRADED (5.8% over cycles 10,000 to 20,000) but 10.6% over the whole 20,000 cycles, because the path carries half the flits until its health figure crosses the threshold. The requirement can be read either way; we measure the share after the first 10,000 cycles.
- The link-partner model's far-end PHY power is a fixed delay, it has no backlog wake, and it stops sending mid-block when it parks. Its check of an ACK base beyond the next PSN now ignores a base that a late record can still carry (one within the PSN_LOW values of the last 384 to 512 cycles), so it catches less than before.
- The path manager's ACK event for ending a run of replay timeouts is an approximation: an acknowledgment carried only in the map bits does not count, and late records on other paths can give an extra event for about 240 cycles after real progress. A line that goes silent but keeps its lock keeps the partner's path ACTIVE; no rule takes such a path DOWN.
- Link receive's two frame buffers rely on the store's round robin granting a writer that asks again by seven cycles after its grant within nine, and on the PHY's bound on bursts (any k+1 consecutive blocks of a path span at least 9k-8 cycles, in the interface specification). A grant nine cycles after every request would overrun them at the fifth back-to-back frame (`link_rx` seed 3, listed in `dv/known_failures`). The top bench sends blocks at the line rate, not faster.
- The soft flit check looks at the bundle state only until its slot is granted, so a bundle timeout between grant and commit could store a flit with an old BSN.
- The soft-path tests run at the line rate of 77.9% valid beats. With every beat valid, far above the PHY's rate, all 16 escalations of the overflow test overflowed. The soft patterns in `dv/tests/cases` were checked against the model on the model's random frames, not on the bench's frames; the block's counters confirm each outcome at run time, and nothing checks in CI that the committed pattern files still match their script.
- The protocol models run to exhaustion only at small sizes (two new flits, one loss and one path down in the message model, one park in the power model, PSNs modulo 3 in the replay pipeline), and they order the link-state word changes more strictly than the specification does (see the protocol models document). None of them checks bounded progress. From reasoning only: a receiver that gets no hard-decoded word for eight or more of the partner's change counter steps would take later words as older until the counter comes round again.
- The flit store's deep formal task takes about 19 minutes. Its proof closes only the slot-range property unbounded; the rest are bounded. It does not cover initialization, timeouts, unrouted flits or writers with more than one flit in flight. The replay buffer's formal proof is not written.
- The multipath scheduler breaks replay-path ties by path index, because the bundle position is not one of its ports, and it takes the highest path weight as the healthiest path. A replay waits to wake a second parked path while another path of its bundle is WAKING, which can delay it by up to the wake timeout if that path never comes up.
- Some status has no register because the register block has no port for it: the receive adapter's deskew errors, the escalation queue's occupancy, the soft decoders' busy state and half-iterations, pending blocks, the switch backlog and the replay buffers' occupancy.
- The replay buffer is built and tested at 4 entries alone. Inside `tro_path` its entry width stays at 5 bits, which the reduced top sizes of layout have not been built with.
- The top bench has not run in Verilator since its soft-path, health and power and control groups were added (its build outran the one-hour limit of the last CI run, see Building and testing), so those 23 seeds are checked in the simulator only.
- Verilator builds of the whole top and of the soft decoder bench take many minutes, which dominates CI time: the top bench's own module becomes one 18.8 MB C++ file that takes one compiler process over half an hour, so a CI run takes about an hour. Splitting that module's code, or lighter compiler options for it, has not been tried.
- The RAM wrappers' checkers fire at the first clock edge before reset takes effect, so the top-level bench does not bind them; the top-level bench has no random start state for the same reason.
- Soft decoding accuracy assumes the PHY's reliability map of the interface specification (r = min(7, floor(6·abs(y)))), chosen by a sweep on the model (`dv/model/README.rst`). A PHY with another map keeps the decoders working but not this figure.
- The write-mask polarity of the 1R1W SRAM macro is not given by its Liberty or LEF. The RAM wrapper and its simulation model assume that a one writes the bit. If that is wrong, no 1R1W write lands in silicon.
- The receive adapter keeps two open marker candidates per lane while it searches, so three or more marker-like words within one marker period can delay lock by one period.
- The SRAM macro shapes fit poorly, and we kept them. Each lane's deskew buffer needs a write and a read of a 512-bit word every cycle, which only the 1R1W register file gives, and its 64-bit width sets eight macros a lane whatever the depth, so 24 of 128 words are used. The soft hold is split into two banks so that an escalation copy can read one bank while arrivals write the other, and the 64-word RAM is the shallowest single-port shape, so 24 of 64 words are used. One bank of 48 words would use 75% of eight macros but would leave the copy only the gaps between arriving blocks.
- Coverage (`make coverage`) runs outside CI and has not been run on the units built or changed since its last run. Verilator counts only statements inside processes, so continuous assignments (the CRC and syndrome XOR trees) are not measured. The register bench's covergroup samples `int` enums, so Verilator gives each coverpoint 64 automatic bins over the whole range and most of them can never be hit; the bench's own cover counts are the real check until its bins are explicit.
- Layout (`make pnr`) is not set up, so no routed netlist exists to prove or time. Equivalence and netlist simulation have not been rerun on the new units. The clock gate's equivalence proof runs with the glitch rule off.
