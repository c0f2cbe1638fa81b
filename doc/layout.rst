Layout flow
===========

The whole block holds some 3.4 million cells, far more than one layout run
can take, so ``make pnr`` lays the block out unit by unit. Every unit goes
through the same steps with one flow config and one constraint file. A unit
is synthesized exactly as ``make synth`` builds it, placed and routed with the
stock OpenROAD-flow-scripts on ASAP7, and its routed netlist is then proved
equal to its RTL. The flow tools and the commands they run are described in
``tools/README.rst``.

What make pnr runs
------------------

``make pnr`` runs the units of ``pnr/units.mk`` one at a time, each on
``PNR_CORES`` cores (2 by default), and prints one row per unit. A unit passes
only if every step below ends normally and gives its figure.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - What it does and checks
   * - Synthesis
     - The unit at the slow corner with the settings of ``syn/synth.mk``, the
       same netlist as ``make synth``. Its inner stages are kept as hints for
       the proof.
   * - Floorplan
     - Square core sized by ``CORE_UTILIZATION``, macro placement with a halo
       of 2 um, taps, power grid and pins
   * - Placement
     - Global and detailed placement, repair of slew, capacitance and fanout,
       which also builds the reset tree
   * - Clock tree
     - Clock tree synthesis, setup and hold repair
   * - Routing
     - Global and detailed routing with repair in between, then fill
   * - Final report
     - Extraction, timing at both corners and the unit's figures
       (``pnr/unit_figures.tcl``), the routed netlist and the GDS
   * - Equivalence
     - The routed netlist (``6_final.v``, without fill, tap and decap cells)
       against the RTL, with memory macros compared at their pins. Where
       that proof ends undecided, it is made again from the reset (``rst_n``
       low for two cycles, where the unit has it), and where that too ends undecided, in two steps:
       the synthesized netlist against the RTL from the reset, then the
       routed netlist against the synthesized one, register by register.

A unit passes when every signal net with two or more pins has wires, the
detailed router reports no DRC violation, the worst setup and hold slack are
zero or more at both corners, and the equivalence checker proves the routed
netlist equal to the RTL. A proof from the reset says less than one from any
power-up state, and the summary row says which of the three passed. A unit
with a path that no clock or port delay
times fails as well. Results are written to ``build/pnr/table.tsv`` and each
unit's folder under ``build/pnr/``.

Config
------

``pnr/config.mk`` is the one flow config. The unit's name, netlist and work
folder come from the make call, and the unit list may give a unit a lower
utilization where its macros would not fit the default core.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Setting
     - Value
     - Reason
   * - ``PLATFORM``
     - ``asap7``
     - RVT cells, with the cells that synthesis avoids also kept out here
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - Setup at the slow corner (SS, 0.63 V), hold at the fast one (FF,
       0.77 V), both timed at every step
   * - ``PLATFORM_TCL``
     - ``pnr/corner_modes.tcl``
     - Reads the libraries of both corners and gives each corner a timing
       mode of its own, so the port clock follows each corner's tree (see
       the port clock below). It runs the platform's own script first.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the six fakeram shapes
     - The macros that the RAM wrappers tile
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fakeram macros have no GDS of their own
   * - ``CORE_UTILIZATION``
     - 40
     - The unit list gives a lower value where a macro would not fit the
       square core, where wide macros crowd it, or where the ports need a
       longer edge (1 for the clock gate, 8 for the path manager, 12 for the
       hard decoder's escalation, 16 for the hard decoder whole, 20 or 25 for
       the RAM units, the receive adapter, the escalation queue and link
       transmit's frame buffer)
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform's value
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - Room for the pins of the macros without wasting the core. The users
       of the 1R1W register file get 8 um across, because all its pins sit
       on one edge at 0.144 um pitch (8 um above and below as well for the
       deskew RAM, 2 um for the receive adapter, whose 32 macros would not
       fit their columns otherwise).
   * - ``MACRO_PLACEMENT_TCL``
     - flow default
     - The RAM units, the receive adapter and the hard decoder's escalation,
       alone and in the whole decoder, place their macros with
       ``pnr/macro_columns.tcl``, see below
   * - ``PLACE_PINS_ARGS``
     - flow default
     - The units whose port bits outnumber the pin places of the default
       core (the path manager with 14,231, the escalation queue with 18,596
       and link transmit's frame buffer with 3,658) take a pin on every track
       and a core sized for the pins. The units with macro columns keep their
       pins off the right edge.
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 10 ps each
     - The repairs see estimated wires, the final timing extracted ones. The
       receive adapter, the soft hold RAM and the hard decoder's escalation,
       alone and in the whole decoder, aim hold 40 ps past zero, see Layout by
       unit.
   * - ``PRE_CTS_TCL``
     - ``pnr/time_reset.tcl``
     - Times the reset from the clock tree on, see below
   * - ``POST_GLOBAL_ROUTE_TCL``
     - flow default
     - The soft hold RAM and the hard decoder's escalation, alone and in the
       whole decoder, repair hold once more with
       ``pnr/global_route_hold.tcl``, see below

Every macro of the RAM wrappers has all its pins on its left edge, on M4 at
three times the track pitch. The flow's macro placer turns and flips macros
freely, and a macro turned by 180 degrees or flipped top to bottom has its
pins half a track off M4, where the router leaves violations.
``pnr/macro_columns.tcl`` therefore places every macro itself, before the
macro placer runs. The macros stand unturned in columns from the right edge
of the core, pins towards the cells, each origin on a 2.16 um grid upwards
(whole rows and M4 tracks) and 0.123 um past a multiple of 0.144 um across.
At that offset no M3 or M5 track runs over the 0.024 um wide pins, so the
router does not drop its vias straight onto them. The unit's own pins keep
off the right edge, behind the macros, because the ports of the soft hold RAM
cannot cross the macro column to the cells (global routing overflowed).

The RAM macros ask 50 ps of hold at every pin. In the soft hold RAM the 2,048
write data bits and the address run from a port straight to the macro pins,
and each needs some 70 ps of buffers at the fast corner. These paths meet
hold on the placement's estimates after the clock tree, but on the global
routes the flow's repair stops at its cap on hold buffers, which it counts
against the unit's cells after synthesis (9 in the soft hold RAM). The soft
hold RAM and the hard decoder's escalation, alone and in the whole decoder,
whose hold data also run from a port to the macros, therefore repair hold
once more after the flow's repair on the global routes, with no cap
(``pnr/global_route_hold.tcl``), and route the changed nets. Their few
registers set the port clock's early latency, which comes out lower on the
extracted wires than on the global routes (64 ps against 84 ps in the soft
hold RAM), so these units also aim hold 40 ps past zero, as the receive
adapter does (see Layout by unit).

Constraints and port budget
---------------------------

Layout uses the unit constraints of synthesis (``syn/tro_unit.sdc``) as they
are, so a unit is timed against the same budget in both. The clock is 533 MHz
(1,876 ps). Port delays refer to a virtual clock of the same period, because a
neighbouring unit launches and captures them at its own registers. From the
floorplan on, that virtual clock takes the arrival of the unit's own clock tree
at its registers as its latency, so a port is timed against a neighbour with a
tree like this one. The earliest arrival is its early latency and the latest
its late one. Each port has a separate maximum and minimum delay.

A neighbour sits at the same corner as the unit, so the port clock has to
follow the tree of the corner that is being timed. The router keeps one
latency for a virtual clock in a timing mode, and the flow's two corners are
two scenes of one mode. With the flow as it stands, the port clock would
span the earliest arrival at the fast corner and the latest at the slow one.
A path from a register to an output would then be checked for hold at the
fast corner against a capture well after the clock edge at its launching
register, and hold repair would pad nearly every port path.

``pnr/corner_modes.tcl`` therefore gives each corner a timing mode of its own,
with one scene and the corner's libraries, and reads every constraint file of
the flow into both modes. The flow sources it where the platform's own script
would run, before the libraries are read, and it sources that script first.
The hook after the floorplan aligns the port clock in each mode, so each
corner's port clock follows that corner's tree alone. The routed escalation
queue has a port clock of 162.8 ps to 203.0 ps at the fast corner and
282.1 ps to 344.8 ps at the slow one (``unit_figures.txt`` of ``make
build/pnr/tro_esc_queue.result``). The model takes it that the block's clock
tree reaches two neighbouring units within the spread of one unit's own tree
at each corner, which the top level has to keep and which no run here checks.

Paths from an input straight to an output have no minimum delay of their
own. With a port clock for each corner their hold check asks for that
corner's spread of the tree and the hold uncertainty, which is the skew the
two neighbours' registers can have, so the port clock checks them like every
other port path.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Meaning
   * - Input delay, maximum
     - 562.8 ps (30%)
     - The neighbour's register and some logic
   * - Input delay, minimum
     - 37.5 ps (2%)
     - A fast clock-to-output of the neighbour
   * - Output delay, maximum
     - 562.8 ps (30%)
     - Logic and setup of the next unit
   * - Output delay, minimum
     - -37.5 ps (-2%)
     - Each output must hold for 2% of the period
   * - Clock uncertainty
     - 40 ps setup, 20 ps hold
     - Skew and jitter left over
   * - Gated clock output (``gclk``)
     - no hold check
     - A clock for its user's registers, whose hold is checked against that
       tree
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     - A typical neighbour

The two budgets do not add up to one period. A unit's path from a register
to an output may take 70% of the period, and its neighbour's path from that
input to a register 70% as well, so a joined path of up to 1.4 periods passes
both layouts. For example, a joined path of 1,000 ps on each side of a port
passes both with 273 ps of slack in each, against a period of 1,876 ps.
Layout thus times each unit against its budget but not the paths between
units, which only the whole block's synthesis times, flat and before layout
(see the README's known issues).

A unit whose ports meet registers in its parent, with no logic in between,
may give all four port delays in ps instead (``PNR_PORT_DELAYS_`` in
``pnr/units.mk``, which the constraints read as ``UNIT_PORT_DELAYS``). Only
the CRC-32 term of link transmit's fixed fields does. In link transmit the
header, control and link-state registers drive its inputs and its outputs go
straight into ``crc_term_reg``, so its ports take the delays of a register at
each end, with some room over the library's figures.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint of ``crc32_data_fixed``
     - Value
     - Meaning
   * - Input delay, maximum
     - 150 ps
     - Clock-to-output of a DFFHQN cell at the slow corner, at most 145 ps
       at an 80 ps clock slew and 5.76 fF
   * - Input delay, minimum
     - 20 ps
     - Clock-to-output at the fast corner less the delay of the driving
       cell, which the port adds
   * - Output delay, maximum
     - 60 ps
     - Setup of the capturing register, at most 56 ps at the slow corner
   * - Output delay, minimum
     - -40 ps
     - Hold of the capturing register, at most 38 ps for slews up to 80 ps

The reset ``rst_n`` is a false path in synthesis and in layout up to clock tree
synthesis, because before placement it is one unbuffered net to every control
register. Placement buffers it like any wide net, and ``pnr/time_reset.tcl``
then takes the false path back in both modes, so the reset is timed at both
corners, with its port delays, from the clock tree to the final report.

Units and sizes
---------------

Every unit of ``syn/synth.mk`` under 40,000 cells at full size is laid out
whole. A larger unit is laid out at the layout sizes of the parameter table in
the interface specification where its RTL takes them as parameters. The cell
counts below are those of synthesis at full size.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Unit
     - Size
     - Note
   * - Common cells (``tro_ram_sp``, ``tro_ram_sp_tile``, ``tro_ram_1r1w``,
       ``tro_clock_gate``, ``tro_fifo``, ``tro_rr_arbiter``, the three CRC-32
       cells, ``tro_flit_check``)
     - whole, default parameters
     -
   * - Soft hold RAM (``ram_sp_hold``), deskew RAM (``ram_1r1w_deskew``)
     - whole, at the shapes of ``syn/synth.mk``
     - 8 macros each
   * - ``tro_rx_adapter``, ``tro_pc_encoder``, ``tro_replay_buffer``
     - whole
     - 20,515, 10,497 and 33,986 cells
   * - ``tro_multipath_sched``, ``tro_path_manager``, ``tro_esc_queue``,
       ``tro_soft_rx``
     - whole
     - 8,803 to 32,258 cells
   * - ``tro_csr``
     - ``PATHS=2 BUNDLES=1``
     - 39,573 cells at full size
   * - ``tro_switch_sched``
     - ``PATHS=2 BUNDLES=1 SLOTS=64``
     - 78,396 cells at full size
   * - ``tro_flit_store``
     - ``PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32``
     - 222,048 cells at full size
   * - ``tro_hard_decoder``
     - by its submodules, and whole
     - 104,567 cells and 16 macros
   * - ``tro_link_rx``
     - by its submodules, and whole
     - 40,651 cells
   * - ``tro_link_tx``
     - by its submodules, and whole
     - 67,795 cells
   * - ``tro_soft_decoder``
     - by its submodules, the SISO unit by its stages
     - 366,698 cells
   * - ``tro_top``
     - not laid out
     - At the layout sizes it still holds two hard decoders and a soft
       decoder, so it is covered unit by unit

The hard decoder, link receive, link transmit and the soft decoder fix their
sizes by the 64x64 code block and the 400-byte frame, which no parameter
scales. Each is laid out by its submodules instead, every one a unit of
``pnr/units.mk`` with the parameters of its instance, the same config and the
same constraints. A submodule's ports get the unit port budget like any
unit's, although in its parent some of them are driven by registers and some
by logic. The CRC term of the fixed fields, which sits alone between
registers, takes the delays of those registers instead. A submodule that holds
more than 40,000 cells itself is laid out at a reduced size where it has a size
parameter, or by its own submodules.

.. list-table::
   :header-rows: 1
   :widths: 24 26 14 36

   * - Parent
     - Layout unit (module)
     - Cells
     - Size and note
   * - Hard decoder
     - ``tro_hd_row_stage``
     - 15,417
     - whole
   * -
     - ``tro_hd_engine``
     - 26,510
     - whole
   * -
     - ``hd_frame_out_2`` (``tro_hd_frame_out``)
     - 44,919
     - ``SLOTS=2`` (the decoder has 3), its size parameter
   * -
     - ``tro_hd_escalation``
     - 14,838
     - whole, 16 macros of the soft hold RAM's shape
   * - Link receive
     - ``tro_lrx_window``
     - 3,661
     - whole
   * -
     - ``ram_1r1w_link`` (``tro_ram_1r1w``)
     - 12,868
     - ``WIDTH=512 DEPTH=6 ADDR_W=3``, the two payload buffers
   * -
     - ``tro_flit_check``
     - 3,698
     - the common cell
   * - Link transmit
     - ``tro_ltx_buffer``
     - 9,780
     - whole, three in the payload part (``tro_ltx_payload``)
   * -
     - ``crc32_data_word``, ``crc32_data_fixed`` (``tro_crc32_data``)
     - 2,890 and 27,218
     - ``DATA_W=512`` (two in the payload part) and ``DATA_W=3168`` (in
       the frame part, ``tro_ltx_frame``), the latter with the port delays
       of its registers
   * -
     - ``crc32_state_trailer`` (``tro_crc32_state``)
     - 168
     - ``DATA_W=32``
   * - Soft decoder
     - ``tro_sd_cross_check``
     - 6,496
     - whole
   * -
     - ``tro_sd_array``
     - 155,834
     - not laid out, see below
   * -
     - ``tro_sd_siso`` (four in the parent)
     - 52,896
     - by its stages: ``tro_sd_soft_in`` (5,111, two in the unit),
       ``tro_sd_least_reliable`` (7,291), ``tro_sd_candidates`` (12,179),
       ``tro_sd_choose`` (11,837) and ``tro_sd_extrinsic`` (9,564)

The soft decoder's array holds the channel values, extrinsic values and
decisions of one 64x64 block in flops and turns them by a row or a column
group every cycle. It has no submodule and no parameter that changes its size,
which the code block fixes, so it is not laid out.

The logic of each parent outside its submodules (its glue) is not laid out
apart from them, because the flow takes a unit flat from its RTL. A glue level
alone would need its submodules as placed blocks with abstracts and timing
models, which this flow does not build. By the difference between the unit and
its submodules in synthesis, the glue holds some 2,900 cells of the hard
decoder, 7,600 of link receive and 1,800 of a SISO unit. In the soft decoder
the submodules alone come to more cells than the unit, because synthesis
merges the decoder logic across their borders. Link receive (40,651 cells), link transmit
(67,795) and the hard decoder (104,567) are therefore also laid out whole,
which covers their glue. The hard decoder holds the escalation's 16 macros and
takes the escalation's settings, at 16% utilization, where two columns hold
the macros as in the escalation's own core. The soft decoder (366,698) is not
laid out whole.

Results
-------

Synthesis by unit
~~~~~~~~~~~~~~~~~

``make synth`` builds each unit of ``syn/synth.mk`` alone at full size, with
the unit constraints, at 533 MHz. Setup slack is judged by synthesis's layout
estimate at the slow corner, with the timing report's own slack beside it,
and both must be positive. We aim for 25 ps in both as margin for the whole
block, which comes out slower than its units. Synthesis aims at the clock
period and stops adding speed once the estimate meets it. Each row below is
from ``make build/synth/UNIT.result`` of the unit alone. The rows were not
all run on one tree. A unit whose RTL changed last was run on the tree that
carried that change, and the others come from an earlier run. The common
cells and the two RAM shapes are not listed here, and their cell counts after
synthesis are in the layout table below. The whole block's full-size run,
which synthesis builds for 90% of the period, is given in the README (Timing
at 533 MHz).

.. list-table::
   :header-rows: 1
   :widths: 20 22 12 8 12 13 13

   * - Unit
     - Part
     - Cells
     - Macros
     - Area (um2)
     - Setup slack, estimate (ps)
     - Setup slack, timing report (ps)
   * - ``tro_rx_adapter``
     - Receive adapter
     - 20,515
     - 32
     - 11,971
     - 93
     - 235
   * - ``tro_hard_decoder``
     - Hard decoder
     - 104,567
     - 16
     - 39,114
     - 145
     - 290.7
   * - ``tro_pc_encoder``
     - Product-code encoder
     - 10,497
     - 0
     - 1,477
     - 2
     - 411
   * - ``tro_link_rx``
     - Link receive
     - 40,651
     - 0
     - 6,043
     - 6
     - 71.7
   * - ``tro_link_tx``
     - Link transmit
     - 67,795
     - 0
     - 9,961
     - 26
     - 78.3
   * - ``tro_replay_buffer``
     - Replay buffer
     - 33,986
     - 2
     - 9,898
     - 58
     - 13.9
   * - ``tro_esc_queue``
     - Escalation queue
     - 22,367
     - 8
     - 15,312
     - 29
     - 38.9
   * - ``tro_soft_decoder``
     - Soft decoder, one of two
     - 366,698
     - 0
     - 52,413
     - 7
     - 145
   * - ``tro_soft_rx``
     - Soft flit check
     - 32,258
     - 0
     - 4,923
     - 64
     - 183
   * - ``tro_flit_store``
     - Flit store
     - 222,048
     - 24
     - 96,896
     - 29
     - 11.1
   * - ``tro_switch_sched``
     - Switch scheduler
     - 79,029
     - 0
     - 10,519
     - 49
     - 147.4
   * - ``tro_multipath_sched``
     - Multipath scheduler
     - 8,803
     - 0
     - 1,128
     - 10
     - 3.5
   * - ``tro_path_manager``
     - Path manager
     - 28,820
     - 0
     - 3,516
     - 2
     - 23.6
   * - ``tro_csr``
     - Register block
     - 39,573
     - 0
     - 5,019
     - 92
     - 201.0

The whole block's macros are the deskew buffers (eight 128x64 register files
for each of four lanes of eight paths, 256), the soft holds (sixteen 64x256
RAMs a path, 128), the flit store (24 of 256x256), the replay data (two
256x256 a path, 16) and the escalation queue (eight 64x256).

The worst paths of five of these units are as follows.

- Link transmit's worst path in the estimate runs from a store word into a
  payload buffer's CRC.
- The soft flit check's worst path in the timing report runs from an input
  straight to ``m_commit_keep``.
- The path manager's worst paths run from the received link-state words
  (``ls_word``) into the partner view and the newest counter. Its nearest
  paths start at ports that the unit constraints let arrive at 30% of the
  period (the received link-state words, the configuration and the health
  events).
- The multipath scheduler's latest path by the estimate runs from an input
  straight to an output (``s_replay_req`` to ``m_desc_valid``), and its
  worst in the timing report from ``path_usable`` into the registered replay
  targets.
- The replay buffer's worst path in the timing report runs from the events
  owed to other paths (``owe_ack_reg``) into the registered ACK event, and
  in the estimate from its used entries into ``room_new``.

Layout by unit
~~~~~~~~~~~~~~

Each row is from ``make build/pnr/UNIT.result`` with ``PNR_CORES=2`` (the
hard decoder whole with 3), on a shared machine, on the RTL as committed and
the constraints and config above. ``make pnr`` runs the same for every one of
the 41 units of ``pnr/units.mk`` and lists each with its result in
``build/pnr/table.tsv``, but the whole ``make pnr`` has not been run in one
go. The cells after layout include the hold buffers in brackets and the
buffers that the flow puts on every port. Slack is the worst of each check,
in ps, on the extracted wires. The area is that of the cells and macros
(fill and taps aside), and the utilization its share of the core.

.. list-table::
   :header-rows: 1
   :widths: 18 12 15 6 12 12 11 5 14 7

   * - Unit
     - Size
     - Cells: synthesis, layout (hold buffers)
     - Macros
     - Area (um2), utilization
     - Setup WC, BC
     - Hold WC, BC
     - DRC
     - Proof
     - Result
   * - ``tro_ram_sp``
     - whole
     - 7,401, 7,858 (47)
     - 0
     - 1,147, 42%
     - 641.3, 964.1
     - 63.2, 21.6
     - 0
     - equivalent
     - pass
   * - ``tro_ram_sp_tile``
     - whole
     - 1, 637 (115)
     - 1
     - 2,840, 26%
     - 957.1, 1000.0
     - 54.5, 10.2
     - 0
     - equivalent
     - pass
   * - ``tro_ram_1r1w``
     - whole
     - 7,473, 8,040 (46)
     - 0
     - 1,155, 42%
     - 645.4, 958.5
     - 44.1, 21.5
     - 0
     - equivalent
     - pass
   * - ``tro_clock_gate``
     - whole
     - 3, 8 (0)
     - 0
     - 1, 2%
     - 199.1, 272.8
     - 68.5, 41.3
     - 0
     - equivalent
     - pass
   * - ``tro_fifo``
     - whole
     - 529, 622 (7)
     - 0
     - 82, 46%
     - 525.3, 620.1
     - 42.9, 16.1
     - 0
     - equivalent
     - pass
   * - ``tro_rr_arbiter``
     - whole
     - 28, 40 (1)
     - 0
     - 4, 61%
     - 391.3, 556.1
     - 37.2, 17.1
     - 0
     - equivalent
     - pass
   * - ``tro_crc32_data``
     - whole
     - 48, 83 (0)
     - 0
     - 8, 64%
     - 326.8, 526.8
     - 52.1, 14.8
     - 0
     - equivalent
     - pass
   * - ``tro_crc32_state``
     - whole
     - 58, 122 (0)
     - 0
     - 13, 67%
     - 308.6, 514.4
     - 68.2, 22.8
     - 0
     - equivalent
     - pass
   * - ``tro_crc32_step``
     - whole
     - 56, 128 (0)
     - 0
     - 15, 67%
     - 287.5, 507.5
     - 68.5, 23.3
     - 0
     - equivalent
     - pass
   * - ``tro_flit_check``
     - whole
     - 3,698, 4,485 (149)
     - 0
     - 642, 45%
     - 617.7, 950.9
     - 27.6, 16.1
     - 0
     - equivalent
     - pass
   * - ``ram_sp_hold``
     - 2048x24
     - 9, 11,550 (7,162)
     - 8
     - 13,391, 27%
     - 721.0, 788.4
     - 12.0, 2.3
     - 0
     - equivalent
     - pass
   * - ``ram_1r1w_deskew``
     - 512x24
     - 2,078, 5,008 (1,171)
     - 8
     - 2,757, 22%
     - 734.1, 972.9
     - 10.9, 3.1
     - 0
     - equivalent
     - pass
   * - ``tro_rx_adapter``
     - whole
     - 20,515, 48,422 (18,811)
     - 32
     - 14,402, 24%
     - 241.3, 477.8
     - 33.2, 0.6
     - 0
     - equivalent
     - pass
   * - ``tro_pc_encoder``
     - whole
     - 10,497, 12,503 (317)
     - 0
     - 1,640, 45%
     - 539.2, 628.0
     - 33.5, 9.4
     - 0
     - equivalent
     - pass
   * - ``tro_esc_queue``
     - whole
     - 22,367, 45,915 (1,764)
     - 8
     - 17,436, 28%
     - 103.9, 401.1
     - 28.8, 8.8
     - 0
     - equivalent
     - pass
   * - ``tro_csr``
     - PATHS=2 BUNDLES=1
     - 11,100, 12,409 (327)
     - 0
     - 1,561, 43%
     - 367.6, 543.4
     - 31.3, 14.6
     - 0
     - equivalent
     - pass
   * - ``tro_hd_row_stage``
     - whole
     - 15,417, 18,816 (992)
     - 0
     - 2,279, 46%
     - 473.6, 881.6
     - 44.2, 10.1
     - 0
     - equivalent
     - pass
   * - ``tro_hd_engine``
     - whole
     - 26,510, 30,913 (678)
     - 0
     - 3,833, 44%
     - 443.4, 610.6
     - 31.4, 12.8
     - 0
     - equivalent
     - pass
   * - ``hd_frame_out_2``
     - SLOTS=2
     - 33,917, 38,065 (936)
     - 0
     - 5,379, 44%
     - 851.0, 1058.9
     - 26.3, 15.6
     - 0
     - equivalent
     - pass
   * - ``tro_hd_escalation``
     - whole
     - 14,838, 35,484 (12,523)
     - 16
     - 28,897, 13%
     - 298.0, 501.5
     - 90.4, 9.9
     - 0
     - equivalent
     - pass
   * - ``tro_hard_decoder``
     - whole
     - 104,567, 157,435 (33,980)
     - 16
     - 44,173, 18%
     - 192.9, 465.9
     - 94.5, 23.9
     - 0
     - equivalent
     - pass
   * - ``tro_lrx_window``
     - whole
     - 3,661, 4,074 (73)
     - 0
     - 517, 43%
     - 549.2, 631.1
     - 38.4, 11.1
     - 0
     - equivalent
     - pass
   * - ``ram_1r1w_link``
     - 512x6
     - 12,868, 14,999 (641)
     - 0
     - 2,062, 44%
     - 649.1, 962.1
     - 42.8, 10.4
     - 0
     - equivalent, x of the RTL as any value
     - pass
   * - ``tro_link_rx``
     - whole
     - 40,651, 48,149 (2,218)
     - 0
     - 6,667, 44%
     - 305.9, 536.4
     - 40.3, 9.9
     - 0
     - equivalent, x of the RTL as any value
     - pass
   * - ``tro_ltx_buffer``
     - whole
     - 9,780, 17,713 (3,083)
     - 0
     - 2,224, 35%
     - 814.9, 1039.8
     - 39.1, 8.5
     - 0
     - equivalent
     - pass
   * - ``crc32_data_word``
     - DATA_W=512
     - 2,890, 3,469 (0)
     - 0
     - 489, 46%
     - 92.4, 417.5
     - 173.0, 74.4
     - 0
     - equivalent
     - pass
   * - ``crc32_data_fixed``
     - DATA_W=3168
     - 27,218, 35,635 (0)
     - 0
     - 4,578, 47%
     - 214.2, 944.3
     - 291.4, 120.3
     - 0
     - equivalent
     - pass
   * - ``crc32_state_trailer``
     - DATA_W=32
     - 168, 233 (0)
     - 0
     - 31, 49%
     - 245.8, 483.8
     - 104.2, 40.3
     - 0
     - equivalent
     - pass
   * - ``tro_link_tx``
     - whole
     - 67,795, 84,358 (1,668)
     - 0
     - 11,257, 45%
     - 118.7, 405.1
     - 29.3, 15.8
     - 0
     - equivalent, x of the RTL as any value
     - pass
   * - ``tro_sd_cross_check``
     - whole
     - 6,496, 7,218 (0)
     - 0
     - 934, 44%
     - 810.4, 1040.8
     - 102.2, 48.0
     - 0
     - equivalent
     - pass
   * - ``tro_sd_soft_in``
     - whole
     - 5,111, 6,070 (0)
     - 0
     - 643, 45%
     - 5.8, 361.2
     - 69.5, 23.7
     - 0
     - equivalent
     - pass
   * - ``tro_sd_least_reliable``
     - whole
     - 7,291, 7,835 (33)
     - 0
     - 1,024, 42%
     - 438.3, 866.1
     - 53.9, 14.0
     - 0
     - equivalent
     - pass
   * - ``tro_sd_candidates``
     - whole
     - 12,179, 14,996 (1,285)
     - 0
     - 1,846, 46%
     - 631.6, 961.1
     - 9.5, 9.0
     - 0
     - equivalent
     - pass
   * - ``tro_sd_choose``
     - whole
     - 11,837, 13,153 (336)
     - 0
     - 1,575, 43%
     - 549.1, 927.2
     - 9.8, 9.8
     - 0
     - equivalent
     - pass
   * - ``tro_sd_extrinsic``
     - whole
     - 9,564, 11,708 (475)
     - 0
     - 1,372, 46%
     - 433.3, 865.4
     - 10.6, 10.4
     - 0
     - equivalent
     - pass
   * - ``tro_replay_buffer``
     - whole
     - 33,986, 41,867 (3,439)
     - 2
     - 10,614, 43%
     - 161.3, 491.4
     - 27.5, 7.9
     - 0
     - equivalent
     - pass
   * - ``tro_multipath_sched``
     - whole
     - 8,803, 9,941 (160)
     - 0
     - 1,223, 44%
     - 80.5, 399.8
     - 9.8, 9.9
     - 0
     - equivalent
     - pass
   * - ``tro_path_manager``
     - whole
     - 28,820, 32,310 (807)
     - 0
     - 3,696, 8%
     - 211.9, 522.4
     - 55.3, 12.3
     - 0
     - equivalent
     - pass
   * - ``tro_soft_rx``
     - whole
     - 32,258, 36,748 (738)
     - 0
     - 5,315, 43%
     - 221.3, 475.6
     - 27.7, 15.8
     - 0
     - equivalent, x of the RTL as any value
     - pass
   * - ``tro_switch_sched``
     - PATHS=2 BUNDLES=1 SLOTS=64
     - 9,504, 10,173 (126)
     - 0
     - 1,430, 42%
     - 461.7, 627.8
     - 19.4, 12.5
     - 0
     - equivalent, x of the RTL as any value
     - pass
   * - ``tro_flit_store``
     - PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32
     - 24,275, 40,834 (3,214)
     - 24
     - 42,179, 41%
     - 314.6, 522.7
     - 48.7, 12.0
     - 0
     - equivalent
     - pass

Not laid out are the soft decoder whole (366,698 cells) with its array
(155,834 cells of flops holding one code block, with no submodule and no size
parameter), the SISO unit whole, and the top, which is covered unit by unit.
The top and the path slice lie outside every layout unit.

The escalation queue has 45,915 cells after layout, of which 1,764 are hold
buffers and most of the rest the buffers on its 18,596 port bits.

The soft hold RAM passes with the second hold repair on the global routes and
hold aimed 40 ps past zero, with 7,162 hold buffers. With hold aimed 10 ps
past zero, it missed by 13.4 ps with the flow's repair alone (3,496 hold
buffers) and by 14.2 ps with the second repair (4,129).

The receive adapter's paths from a register to an output meet hold on the
estimated wires of repair and lose slack on the extracted wires of the final
report, where the clock tree's spread, and with it the span of the port
clock, comes out otherwise. With hold repair aimed 10 ps past zero it ended
2.1 ps short (38,370 cells, 8,755 hold buffers), with 25 ps 0.2 ps short
(43,979 cells, 14,369 hold buffers), and with 40 ps it passes with 0.6 ps
(48,422 cells, 18,811 hold buffers). A hold repair on the routed wires would
need fewer buffers, and the flow has none.

The CRC-32 term of link transmit's fixed fields (``crc32_data_fixed``) is a
3,168-input XOR cone. Its ports go straight to registers in link transmit, so
there it runs from registers to a register in a whole cycle, while the unit
port budget gives a path from an input port to an output port only 40% of
the period. Under that budget it missed setup by 163.2 ps at the slow corner.
With the port delays of a register at each end (see Constraints and port
budget) it passes with 214.2 ps.

The payload RAM of link receive is proved with the RTL's x taken as any value,
because at six words its RTL reads words 6 and 7 of the 3-bit address as x,
which link receive never asks for. With the x to be matched whatever it holds,
the proof ended undecided.

Link receive is also laid out whole, to cover its own logic outside the
submodules. It holds the two payload RAMs that read x past their depth. With
that x to be matched, its proofs from power-up and from the reset ended
undecided after 1,200 s each on a routed netlist that met timing. Proved with
the x taken as any value, as the RAM alone is, it passes.

Link transmit is laid out whole the same way. It picks its three frame buffers
with 2-bit pointers, so its RTL reads the occupancy, PSN, fields, payload, word
count and CRC of a fourth buffer as x. The pointers start at zero and wrap
after the third buffer, so by our reading of the RTL they never get there, but
no assertion checks it. Its proof takes that x as any value, and the run
passes in 8.5 minutes with 1,838 hold buffers. On the same routed netlist we
also ran the proofs that have to match the x, and both ended undecided after
1,200 s, from power-up with 219 registers of the RTL left without a partner and
from the reset.

The hard decoder's escalation overflowed global routing at 25% utilization
(171,376 tracks short at the 12th of 30 extra iterations, where the run was
stopped). At 12% it passes, with hold aimed 40 ps past zero and the second
repair on the global routes.

The hard decoder is laid out whole with the escalation's settings at 16%
utilization, which gives a core of some 496 um on a side with the 16 macros
in two columns of nine and seven, as in the escalation's own core. It passes
in 35 minutes with ``PNR_CORES=3`` and its proof held from any power-up
state. Of its 157,147 cells after layout, 35,070 are hold buffers, most of
them on the hold data from its ports to the macros. Global routing ended with
6,955 tracks over the adjusted capacity, most of them on M6 near the macro
columns, and detailed routing cleared every violation.

The soft flit check and the switch scheduler at its reduced size read arrays
past their ends. The soft flit check's two payload buffers are six-word RAMs
read at a 3-bit word counter. The counter can pass word 5 after a flit, but no
read is enabled there, so from the reset words 6 and 7 are never read (by our
reading of the RTL, and the RAM checker asserts it in simulation). At
``SLOTS=64`` and one bundle the switch scheduler still carries 9-bit slot and
2-bit bundle numbers, so its links, queue tails, slot destinations and bundle
pulses are read past their ends for slots and bundles that this size never
has. At full size every such index fits its array exactly. The RTL gives x
there, and the netlist may give any value. Both units are therefore proved
with such an x taken as any value (``PNR_UNDEFINED_READS_`` in
``pnr/units.mk``), like link receive's payload RAM. Both proofs held from any
power-up state, in 11 s for the switch scheduler and 31 s for the soft flit
check. On the same routed netlists we also ran the proof that has to match the
x whatever it holds, and both ended undecided with no relation found between
the registers: the switch scheduler after about 8.5 minutes with 22 registers
of the RTL left without a partner, and the soft flit check after about 9
minutes with 1,024 register inputs apart, as many as the read data bits of its
two buffers.

Equivalence
~~~~~~~~~~~

``make eq`` synthesizes each unit of ``syn/synth.mk`` again and proves the
netlist equal to its RTL, with the macros compared at their pins. It was run
unit by unit with ``make build/eq/UNIT.result``, each unit on RTL that is the
same as its committed RTL. Every unit but the whole block is proved
equivalent.

.. list-table::
   :header-rows: 1
   :widths: 34 14 36 16

   * - Unit
     - Cells
     - Note
     - Result
   * - ``tro_clock_gate``
     - 3
     - glitch rule off
     - equivalent
   * - ``tro_soft_rx``, ``tro_link_rx``, ``tro_link_tx``
     -
     - reads past an array's end, proved with the RTL's x there taken as
       any value, as in layout
     - equivalent
   * - ``tro_flit_store``
     - 222,048
     - 63 s of proof
     - equivalent
   * - ``tro_soft_decoder``
     - 375,541
     - the largest, 243 s of proof and 8.5 GB
     - equivalent
   * - The other 20 units of ``syn/synth.mk``
     -
     -
     - equivalent
   * - ``tro_top``
     - 3,390,726
     - see below
     - not run

The whole block was not run, because the proof's memory grew from 2.7 GB at
103,000 cells to 8.5 GB at 376,000, which points far past the 23 GB of the
machine at 3.4 million cells. The block's equivalence is therefore covered
only unit by unit, and the top's own logic outside its units is not proved.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make gls`` runs benches on synthesized netlists from unknown register and
RAM values, and checks that every control output is known once reset has
ended and every field while its valid is high (test plan, Gate-level tests).
The whole block's control outputs are ``m_tx_valid``, ``phy_pwr_req``,
``s_apb_pready``, ``s_apb_pslverr`` and ``irq``. Each row was run with its own
``make build/gls/BENCH/SEED.result``, not as one ``make gls``. The top row is
on the netlist that ``make synth`` (unit ``tro_top``) built of the RTL as
committed, given as ``GLS_NETLIST_tro_top``. The datapath rows were run on
netlists of encoder, receive adapter and hard decoder RTL that is the same as
the committed RTL.

.. list-table::
   :header-rows: 1
   :widths: 14 20 44 10 12

   * - Bench, seed
     - Netlists
     - Result
     - Simulation
     - Memory
   * - ``hard_decoder`` 1
     - receive adapter, hard decoder
     - pass: 38,988 bench checks, 18,454 cycles after reset with no unknown
       control output, 3,096 adapter beats and 17,086 decoder transfers with
       known fields
     - 5 s
     - 339 MB
   * - ``hard_decoder`` 2
     - receive adapter, hard decoder
     - pass: 38,876 bench checks, 18,547 cycles after reset with no unknown
       control output, 3,096 adapter beats and 16,999 decoder transfers with
       known fields
     - 5 s
     - 322 MB
   * - ``hard_decoder`` 3
     - receive adapter, hard decoder
     - pass: 38,533 bench checks, 18,368 cycles, 3,096 adapter beats and
       16,864 decoder transfers with known fields
     - 4 s
     - 324 MB
   * - ``datapath_loop`` 1
     - encoder, receive adapter, hard decoder
     - pass: 395,145 bench checks, 89,350 cycles after reset with no unknown
       control output, 85,948 encoder, 46,146 adapter and 56,840 decoder
       transfers with known fields
     - 17 s
     - 464 MB
   * - ``datapath_loop`` 2
     - encoder, receive adapter, hard decoder
     - pass: 395,472 bench checks, 89,426 cycles, 86,073 encoder, 46,160
       adapter and 56,889 decoder transfers with known fields
     - 17 s
     - 445 MB
   * - ``datapath_loop`` 3
     - encoder, receive adapter, hard decoder
     - pass: 394,794 bench checks, 89,280 cycles, 85,882 encoder, 46,134
       adapter and 57,059 decoder transfers with known fields
     - 17 s
     - 480 MB
   * - ``top_link`` 1
     - whole block, 3,390,726 cells and 432 macros
     - pass: 1,048 bench checks, every link up and the traffic delivered and
       checked by the scoreboard, 6,275 cycles after reset with no unknown
       control output, 11,717 transfers (``m_tx_valid`` beats and APB reads)
       with known fields
     - 115 s
     - 6.7 GB
