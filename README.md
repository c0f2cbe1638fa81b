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

Every unit is built and joined at the top, and the block carries traffic end to end: thirteen of the fourteen top-level tests pass in both simulators, from bring-up through loss, replay, reorder, wrap, duplicates, backpressure, reset and restart. The throughput target is missed (see below). The bad-path and low-load tests and the top-level tests of the soft path are not written yet, because the link-partner model does not yet park, drain or report receive health, and no top-level test escalates a block.

| Part | Where | Tests |
|---|---|---|
| Shared definitions and the ports of every unit | `rtl/tro_defs.vh`, `rtl/**` | lint and elab of every unit and the top |
| Common cells: RAM wrappers over the ASAP7 SRAM macros, clock gate, FIFO, round-robin arbiter, CRC-32 step, flit check | `rtl/common/` | `dv/tb/common_*`, bound checkers |
| Receive adapter and product-code encoder | `rtl/path/tro_rx_*.v`, `tro_pc_encoder.v` | `dv/tb/datapath_loop`, `top_link` |
| Hard fast-path decoder with its soft hold and escalation port | `rtl/path/tro_hard_decoder.v`, `tro_hd_*.v` | `dv/tb/hard_decoder`, `datapath_loop`, `top_link` |
| Link receive: streamed store writes, flit check, receive window and NAK rule, pending blocks, piggybacked fields | `rtl/path/tro_link_rx.v`, `tro_lrx_*.v` | `top_link` |
| Link transmit: back-to-back frames with control fill, cut-through reads, replay reads, headers, CRC | `rtl/path/tro_link_tx.v`, `tro_ltx_*.v` | `top_link` |
| Replay buffer: 32 data entries in SRAM, 64-entry PSN window, merged ACK updates, generations, replay marks, timer | `rtl/path/tro_replay_buffer.v`, `tro_rb_*.v` | `dv/tb/replay_buffer`, `top_link` |
| Escalation queue and soft flit check | `rtl/core/tro_esc_queue.v`, `tro_soft_rx.v` | bound checkers only (no test escalates a block yet) |
| Soft decoder: four pipelined row SISO units, syndrome check, early stop | `rtl/core/tro_soft_decoder.v`, `tro_sd_*.v` | `dv/tb/soft_decoder` |
| Flit store: two bank groups, reorder windows, credits with reservations, in-order release, discards | `rtl/core/tro_flit_store.v`, `tro_fs_*.v` | `dv/tb/flit_store`, `top_link`, formal proof |
| Switch scheduler and multipath scheduler | `rtl/core/tro_switch_sched.v`, `tro_multipath_sched.v` | `top_link` |
| Path manager: power handshake, restart exchange, bundle initialization and timeout, link-state word, health figure, DEGRADED, drain and park with leader and follower, consolidation and wake, clock gates of parked slices and idle soft decoders | `rtl/core/tro_path_manager.v`, `tro_pm_*.v` | `top_link` (bring-up, restart, DOWN); health and power only by its bound checker |
| Top: eight path slices, every shared unit, the replay data bus | `rtl/top/` | `top_link` |
| APB register block | `rtl/core/tro_csr*.v` | `dv/tb/csr`, `top_link` |
| Reference model: component and product code checked by galois, CRC by zlib, frame layout, channel noise, float and bit-exact fixed-point soft decoders | `dv/model/` | `dv/model/tests` (pytest) |
| Link-partner model, memory-traffic sources, delivery scoreboard, fast-path monitor | `dv/bfm/` | `partner_loop`, `top_link` |
| Protocol models of the link messages, path power and the replay pipeline | `model/` | `make model` |

The specification is `doc/interface.rst` (ports, lane format, code block, frame, link protocol, path states, soft decoding arithmetic, errors and the register map). `doc/units.rst` fixes the ports and timing between units, `doc/design_review.rst` holds the design review with the test that covers each case, `doc/protocol_models.rst` the protocol models and `doc/test_plan.rst` the test plan. Software sees the registers through `sw/tro_regs.h`.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Fast-path latency, last beat in to first beat out, no contention | at most 48 cycles | 42 cycles worst of 64 lone flits arriving at every beat of the output's block (mean 38.2) | `make test` (`top_link` seed 3) |
| Throughput, eight paths at line rate, raw BER 1e-5, no loss | at least 98% of payload capacity over 100,000 cycles | 85.5% in the simulator and 88.9% in Verilator over 10,000 cycles, missed; 86.7% over 100,000 cycles with 69,922 flits delivered exactly once and none lost, measured before the path manager's health and power part landed | `make test` (`top_link` seed 12); `make throughput` |
| Soft decoder against the fixed-point model | bit-exact on 2,000 blocks | bit-exact on 2,000 noise blocks (raw BER 1e-3 to 5e-2) and 94 directed blocks, every output bit, outcome and half-iteration count | `make test` (`soft_decoder`) |
| Soft decoder cycles per block | 8 to load, at most 256 to decode, 8 to unload | 8, 32 per half-iteration, 8; at most 272 | `make test` (`soft_decoder`) |
| Hard decoder, last beat in to verdict | 22 cycles (budget) | 18 cycles, fixed | `make test` (`hard_decoder`) |
| Receive adapter latency | 3 cycles (budget) | 3 cycles | `make test` (`datapath_loop`) |
| Encoder latency | 2 cycles (budget) | 2 cycles | `make test` (`datapath_loop`) |
| Soft decoding accuracy: fixed-point FER over float FER, 10,000 blocks at float FER near 1e-2 | at most 1.5 | 0.98 (float 0.0098, fixed 0.0096, seed 1) | `make accuracy` |
| Flit store formal proof at 16 slots and a window of 4 | proved | slot range unbounded; ownership, release once and in order, no duplicate, nothing lost, outcome table and progress within 8 cycles bounded at depth 14 (outcome and progress also at 24) | `make formal` |
| Mutants of the units whose own tests pass (common cells, adapter, encoder, hard decoder, registers, flit store, replay buffer, soft decoder) | killed or waived with a reason | 17 of 19 killed, 2 equivalent and waived | `make mutants` |
| Line and branch coverage | 90% each | not measured on the new units | `make coverage` |

### Timing at 533 MHz

Each unit was synthesized on its own at the slow corner, and the setup slack is judged by synthesis's layout estimate, as `make synth` does. The units built before the link layer keep the figures of their last run (10 ps to 375 ps). The new units were run one at a time through `make synth`'s unit targets while they were built, not in one final `make synth` run, so some figures predate the last changes to their unit (link receive's early store request, the round-robin credits, the path manager's health and power part).

| Unit | Cells | Setup slack, estimate | Setup slack, timing report |
|---|---|---|---|
| Link receive | 39,553 | 4 ps | 184 ps |
| Replay buffer | 31,595 | 5 ps | -115 ps (`psn_low`) |
| Link transmit | 46,629 | 8 ps | not recorded |
| Switch scheduler | not recorded | 49 ps | 23 ps |
| Multipath scheduler | not recorded | 3 ps | 22 ps |
| Escalation queue | not recorded | 2 ps | -53 ps (same-cycle refusal, port to port) |
| Soft flit check | not recorded | 13 ps | 192 ps |
| Path manager, bring-up part | 11,525 | 32 ps | 50 ps |
| Soft decoder | not run as a whole | one SISO unit: 295 ps after sizing | |
| Flit store | 200,260 | -683 ps, missed | -1,116 ps (reorder heads to the event counts) |

## Building and testing

CI runs `bash .ci/run`, which installs what it needs and then runs the test command:

```
make lint test elab mutants
```

The last run from a fresh clone with an empty HOME gave 321 passed, 0 failed, with the two throughput runs listed as known failures, in 29 minutes on an 8-core machine. The Verilator build of the whole top takes most of that time, so CI is well over its ten-minute aim.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build and top; waivers with their reasons are in `scripts/lint_waivers.vlt` |
| `make test` | every bench on each seed of its `seeds` file, in the simulator with assertions and in Verilator, and the reference model's pytest tests; ends with `N passed, N failed` |
| `make elab` | synthesis reads every unit and the whole top and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their catching benches, for the units whose tests pass |
| `make throughput` | the top's throughput test over 100,000 cycles (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make accuracy` | the soft decoding accuracy measurement (outside CI, several minutes on eight cores) |
| `make synth` | synthesis and timing of each unit at 533 MHz (outside CI) |
| `make eq` | each synthesized unit proved equal to its RTL (outside CI) |
| `make gls` | the datapath benches on the synthesized netlists, from X (outside CI) |
| `make formal` | formal proofs of the FIFO, the arbiter and the flit store, each with a cover task (outside CI) |
| `make coverage` | line and branch coverage of the RTL in Verilator over every bench and seed, per file and in total, with the exclusions of `dv/coverage_exclusions` (outside CI) |
| `make pnr` | not set up yet |

Failing cases that are known and listed in `dv/known_failures` are reported but do not fail `make test`. The flow tools, their versions and which step each runs are described in `tools/README.rst`.

Python 3 with numpy, galois and pytest runs the reference model. The simulator, synthesis, Verilator, slang and rumur must be on `PATH`.

## Known issues

- Throughput is 85.5% to 88.9% of payload capacity against the 98% requirement (`top_link` seed 12, listed in `dv/known_failures`). Two changes were tried: shared credits now go round robin over the bundles and VCs (from 79.1%), and one held grant per path in the multipath scheduler (no gain, not kept). The remaining limit is the shared offer bus between the multipath scheduler and the eight link transmitters: a new flit offered to a path whose link transmit already holds two flits waits there under the stream rule and blocks every other path, so output paths send control flits in about a tenth of their block times and the partners wait on credit. Offering only to paths that can take a flit reached 91% in an experiment.
- The bad-path and low-load targets are not measured. The path manager's health and power part is built and was run against a second manager in its designer's bench, but no committed test drives it, because the link-partner model does not park, drain or report receive health. Without a parking partner the block, as leader of a bundle at low load, drains a path and holds it DRAINING until the drain limit.
- With the default settings a DEGRADED path never recovers: H - (H >> S) stops falling once H is below 2^S, so H stays at 63 or more with SHIFT 6, above the default DEGRADE_LEAVE of 32. The specification must round the decay up or raise the default.
- The path manager has no per-path ACK event, so the run of DOWN_TIMEOUTS consecutive expiries ends when the path's PSN window empties rather than on the first ACK. Nothing shows yet that a parked slice needs no clock: a one-cycle event left high at its last clock edge would stay high while the clock is stopped.
- No top-level test escalates a block, so the escalation queue, the soft flit check and the soft decoders in the top are exercised only by their bound checkers; the soft decoder's own bench covers the decoder alone. The soft flit check has no bundle-running input, so a soft result for a bundle that is not running is stored where the specification discards it.
- Link receive's two frame buffers cover one nine-cycle store wait but not a run of them: with back-to-back frames and long waits on every grant its designer's bench overran the buffers (the frame is dropped and replayed, and the checker's `a_no_overrun` fires).
- The flit store misses 533 MHz by 683 ps by the layout estimate (`make synth`, unit `tro_flit_store`), with failing paths from the reorder heads and slot table through classification, release and the event counts. No fix has been tried yet.
- Timing: the replay buffer's timing report shows -115 ps on `psn_low`, the escalation queue's -53 ps on its same-cycle refusal, and the margins by the estimate are 2 to 8 ps on several new units. The soft decoder has not been synthesized as a whole, and each of its instances holds about 41 kbit of array flops and 30,000 pipeline flops.
- A replay entry's 2-bit generation can wrap while a PSN entry opened before a bundle flush is still open, so a stale ACK could free a live entry; closing every PSN entry on a flush would remove this.
- The multipath scheduler breaks replay-path ties by path index, because the bundle position is not one of its ports, and it takes the highest path weight as the healthiest path.
- The replay buffer is built and tested at 4 entries alone. Inside `tro_path` its entry width stays at 5 bits, which the reduced top sizes of layout have not been built with.
- Verilator builds of the whole top and of the soft decoder bench take many minutes (the top makes several hundred megabytes of C++), which dominates CI time.
- The RAM wrappers' checkers fire at the first clock edge before reset takes effect, so the top-level bench does not bind them; the top-level bench has no random start state for the same reason.
- Soft decoding accuracy is judged against a float decoder that sees the same hard bits and 3-bit reliabilities as the block (`make accuracy`: ratio 0.98). Against a float decoder given the unquantised line values the fixed-point frame error rate is 3.1 times higher at the same noise point (0.0096 against 0.0031). That gap is the cost of the PHY interface's 3-bit reliability, which the block cannot change. The reliability map has not been swept.
- The write-mask polarity of the 1R1W SRAM macro is not given by its Liberty or LEF. The RAM wrapper and its simulation model assume that a one writes the bit. If that is wrong, no 1R1W write lands in silicon.
- The receive adapter keeps two open marker candidates per lane while it searches, so three or more marker-like words within one marker period can delay lock by one period.
- The SRAM macro shapes fit poorly: each lane's 24-word deskew buffer takes eight 128-word register-file macros (256 on the chip), and each soft hold bank takes eight 64-word macros.
- Coverage (`make coverage`) runs outside CI and has not been run on the new units. Verilator counts only statements inside processes, so continuous assignments (the CRC and syndrome XOR trees) are not measured. The register bench's covergroup samples `int` enums, so Verilator gives each coverpoint 64 automatic bins over the whole range and most of them can never be hit; the bench's own cover counts are the real check until its bins are explicit.
- Layout (`make pnr`) is not set up, so no routed netlist exists to prove or time. Equivalence and netlist simulation have not been rerun on the new units. The clock gate's equivalence proof runs with the glitch rule off.
- The protocol models run to a depth bound (16 rules for the two message models, 26 for the replay pipeline), not to exhaustion, and none of them checks bounded progress. The message models never lose or delay the partner's control flits and do not exempt `INIT` words from the counter comparison (see the protocol models document).
- The link-partner model does not implement park, drain, leader and follower, soft decoding, receive health or the power handshake's park. It found points the specification still leaves open: an old epoch and a not yet accepted one look alike after a reset, the ACK record sent before any receive window exists, whether flits without a BSN are discarded at initialization, and whether the PSN of a flit discarded while its bundle is not running is marked (link receive marks it).
- The flit store's formal proof closes only the slot-range property unbounded; the rest are bounded. It does not cover initialization, timeouts, unrouted flits or writers with more than one flit in flight. The replay buffer's formal proof is not written.
