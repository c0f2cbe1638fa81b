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

The block does not carry traffic end to end yet. What is built and tested today:

| Part | Where | Tests |
|---|---|---|
| Shared definitions and the ports of every unit | `rtl/tro_defs.vh`, `rtl/**` | lint and elab of every unit |
| Common cells: RAM wrappers over the ASAP7 SRAM macros, clock gate, FIFO, round-robin arbiter, CRC-32 step, flit check | `rtl/common/` | `dv/tb/common_*`, bound checkers |
| Receive adapter and product-code encoder | `rtl/path/tro_rx_*.v`, `tro_pc_encoder.v` | `dv/tb/datapath_loop` |
| Hard fast-path decoder with its soft hold and escalation port | `rtl/path/tro_hard_decoder.v`, `tro_hd_*.v` | `dv/tb/hard_decoder`, `dv/tb/datapath_loop` |
| APB register block | `rtl/core/tro_csr*.v` | `dv/tb/csr` |
| Reference model: component and product code checked by galois, CRC by zlib, frame layout, channel noise, float and bit-exact fixed-point soft decoders | `dv/model/` | `dv/model/tests` (pytest) |
| Link-partner model, memory-traffic sources and delivery scoreboard, the far end of the top-level tests to come | `dv/bfm/` | `dv/tb/partner_loop` (two partners back to back) |
| Protocol models of the link messages, path power and the replay pipeline | `model/` | `make model` |

Link receive, link transmit, the replay buffer, the escalation queue, the soft decoders and their receive path, the flit store, the switch scheduler, the multipath scheduler and the path manager have their ports fixed and their outputs held inactive. `tro_path` and `tro_top` have their final ports but do not join the units yet. Until the soft decoders exist, the escalation queue refuses every escalation.

The specification is `doc/interface.rst` (ports, lane format, code block, frame, link protocol, path states, soft decoding arithmetic, errors and the register map). `doc/units.rst` fixes the ports and timing between units, `doc/design_review.rst` holds the design review, `doc/protocol_models.rst` the protocol models and `doc/test_plan.rst` the test plan. Software sees the registers through `sw/tro_regs.h`.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Hard decoder, last beat in to verdict | 22 cycles (budget) | 18 cycles, fixed | `make test` (`hard_decoder`) |
| Receive adapter latency | 3 cycles (budget) | 3 cycles | `make test` (`datapath_loop`) |
| Encoder latency | 2 cycles (budget) | 2 cycles | `make test` (`datapath_loop`) |
| Soft decoding accuracy: fixed-point FER over float FER, 10,000 blocks at float FER near 1e-2 | at most 1.5 | 0.98 (float 0.0098, fixed 0.0096, seed 1) | `make accuracy` |
| Setup slack at 533 MHz, slow corner, layout estimate of synthesis | not negative | 10 ps (flit check) to 375 ps; hard decoder 142 ps, adapter 132 ps, encoder 13 ps, register block 36 ps; no unintended latch | `make synth` |
| Synthesized netlist equal to its RTL | every unit | 16 of 16 units proved | `make eq` |
| Benches on the synthesized netlists, from X | pass, control outputs known after reset | hard decoder and loop benches, 6 of 6 runs | `make gls` |
| Formal proofs of the FIFO and arbiter (order, no loss or duplication, bounded wait) | proved | 4 of 4 tasks, unbounded | `make formal` |
| Mutants of the built units | killed or waived with a reason | 9 of 10 killed, 1 equivalent and waived | `make mutants` |
| Line and branch coverage of the built RTL | 90% each | 100% of 754 lines and 304 branches, 18 exclusions with reasons | `make coverage` |
| Fast-path latency, throughput, bad path, low load | see the requirements | not measured, the top does not carry traffic yet | |

## Building and testing

CI runs `bash .ci/run`, which installs what it needs and then runs the test command (about ten minutes on an idle 8-core machine, where the last run gave 260 passed, 0 failed):

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build and top; waivers with their reasons are in `scripts/lint_waivers.vlt` |
| `make test` | every bench on each seed of its `seeds` file, in the simulator with assertions and in Verilator, and the reference model's pytest tests; ends with `N passed, N failed` |
| `make elab` | synthesis reads every unit and refuses latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` against their catching benches, for the units whose tests pass |
| `make model` | the Murphi protocol models (outside CI) |
| `make accuracy` | the soft decoding accuracy measurement (outside CI, several minutes on eight cores) |
| `make synth` | synthesis and timing of each built unit at 533 MHz (outside CI) |
| `make eq` | each synthesized unit proved equal to its RTL (outside CI) |
| `make gls` | the datapath benches on the synthesized netlists, from X (outside CI) |
| `make formal` | formal proofs of the FIFO and the arbiter, each with a cover task (outside CI) |
| `make coverage` | line and branch coverage of the RTL in Verilator over every bench and seed, per file and in total, with the exclusions of `dv/coverage_exclusions` (outside CI) |
| `make pnr` | not set up yet |

Failing cases that are known and listed in `dv/known_failures` are reported but do not fail `make test`. The flow tools, their versions and which step each runs are described in `tools/README.rst`.

Python 3 with numpy, galois and pytest runs the reference model. The simulator, synthesis, Verilator, slang and rumur must be on `PATH`.

## Known issues

- The block does not carry traffic yet. Link receive, link transmit, the replay buffer, the escalation queue (which refuses every escalation), the soft decoders and their receive path, the flit store, the switch scheduler, the multipath scheduler and the path manager are not built, and `tro_path` and `tro_top` do not join the units. The fast-path latency, throughput, bad-path and low-load targets are therefore not measured, and the top-level testbench does not exist.
- The soft decoder RTL and its 2,000-block bit-exact comparison with the fixed-point model do not exist yet.
- Soft decoding accuracy is judged against a float decoder that sees the same hard bits and 3-bit reliabilities as the block (`make accuracy`: ratio 0.98). Against a float decoder given the unquantised line values the fixed-point frame error rate is 3.1 times higher at the same noise point (0.0096 against 0.0031). That gap is the cost of the PHY interface's 3-bit reliability, which the block cannot change.
- The write-mask polarity of the 1R1W SRAM macro is not given by its Liberty or LEF. The RAM wrapper and its simulation model assume that a one writes the bit. If that is wrong, no 1R1W write lands in silicon.
- The receive adapter keeps two open marker candidates per lane while it searches, so three or more marker-like words within one marker period can delay lock by one period.
- The SRAM macro shapes fit poorly: each lane's 24-word deskew buffer takes eight 128-word register-file macros (256 on the chip), and each soft hold bank takes eight 64-word macros.
- Timing is judged by synthesis's layout estimate (`make synth`). Some margins are small (flit check 10 ps, encoder 13 ps, register block 36 ps), and the fast corner shows hold misses of 10 to 40 ps before clock tree synthesis and hold repair, on port-to-register paths, SRAM data pins and the clock gate's output.
- Coverage (`make coverage`) runs outside CI. Verilator counts only statements inside processes, so continuous assignments (the CRC and syndrome XOR trees) are not measured. The register bench's covergroup samples `int` enums, so Verilator gives each coverpoint 64 automatic bins over the whole range and most of them can never be hit; the bench's own cover counts are the real check until its bins are explicit. The loop bench prints the cover `slipped_block_ok` without requiring it, and it stays at zero.
- Layout (`make pnr`) is not set up, so no routed netlist exists to prove or time. The clock gate's equivalence proof runs with the glitch rule off, so glitches on its output are not checked.
- The protocol models run to a depth bound (16 rules for the two message models, 26 for the replay pipeline), not to exhaustion, and none of them checks bounded progress: unbounded runs did not finish in five minutes. The message models never lose or delay the partner's control flits and do not exempt `INIT` words from the counter comparison (see the protocol models document).
- The link-partner model does not yet implement park, drain, leader and follower, soft decoding, receive health, the power handshake or the bundle timeout, nor the rule that `INIT_ACK` loads the credit count, so one of its seeds fails (listed in `dv/known_failures`). It also found points the specification still leaves open: an old epoch and a not yet accepted one look alike after a reset, the ACK record sent before any receive window exists, whether flits without a BSN are discarded at initialization, and whether the PSN of a flit discarded while its bundle is not running is marked.
