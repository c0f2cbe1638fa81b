Layout flow
===========

The whole block holds some 3.2 million cells, far more than one layout run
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
       longer edge (1 for the clock gate, 8 for the path manager, 20 or 25
       for the RAM units, the receive adapter and the escalation queue)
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
     - The RAM units and the receive adapter place their macros with
       ``pnr/macro_columns.tcl``, see below
   * - ``PLACE_PINS_ARGS``
     - flow default
     - The units whose port bits outnumber the pin places of the default
       core (the path manager with 14,195 and the escalation queue with
       18,596) take a pin on every track and a core sized for the pins. The
       units with macro columns keep their pins off the right edge.
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 10 ps each
     - The repairs see estimated wires, the final timing extracted ones. The
       receive adapter aims hold 25 ps past zero, because at 10 ps a path
       from a register to an output ended 0.6 ps short.
   * - ``PRE_CTS_TCL``
     - ``pnr/time_reset.tcl``
     - Times the reset from the clock tree on, see below
   * - ``POST_CTS_TCL``
     - flow default
     - The RAM units, the receive adapter and the escalation queue repair
       hold once more with ``pnr/hold_repair.tcl``, see below

Every macro of the RAM wrappers has all its pins on its left edge, on M4 at
three times the track pitch. The flow's macro placer turns and flips macros
freely. Turned by 180 degrees or flipped top to bottom, a macro has its pins
half a track off M4, and the deskew RAM ended routing with 799 violations at
the two macros that were placed so. ``pnr/macro_columns.tcl`` therefore places
every macro itself, before the macro placer runs. The macros stand unturned in
columns from the right edge of the core, pins towards the cells, each origin on
a 2.16 um grid upwards (whole rows and M4 tracks) and 0.123 um past a multiple
of 0.144 um across. At that offset no M3 or M5 track runs over the 0.024 um
wide pins. A first try on the 0.432 um grid put a track on every pin, the
router dropped its vias straight onto them, and the deskew RAM ended with 3,211
violations on the pin edges of all eight macros. The unit's own pins then keep
off the right edge, behind the macros, because the ports of the soft hold RAM
could not cross the macro column to the cells (global routing overflowed).

The flow's hold repair stops once its buffers reach a fifth of the cells. In
the RAM units, the receive adapter and the escalation queue nearly every
register is on a port path, and each of these paths needs hold buffers (see
the port clock below), so that repair stopped with hundreds of ends still
short. ``pnr/hold_repair.tcl`` repairs hold once more after the clock tree,
with no cap. The deskew RAM took another 4,023 hold buffers there.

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

The virtual clock has one latency for both corners, so it runs from the
earliest arrival at the fast corner to the latest at the slow one. A clock
latency report on the escalation queue as routed by ``make
build/pnr/tro_esc_queue.result`` before these changes had the tree reach the
registers from 152.8 ps to 202.9 ps at the fast corner and from 261.6 ps to
346.4 ps at the slow one, and the port clock span 152.8 ps to 330.6 ps at
both. A path from an input straight to an
output was therefore checked for hold against a skew of 177.7 ps, which no
single corner has, and the queue's request-to-refuse path missed hold by
134.2 ps. Such paths, whose two ends are both registers of neighbours, now
have a minimum delay of their own (table below) that takes the place of their
hold check. Their setup check stays on the port clock. The one latency also
makes a path from a register to an output need more hold buffers at the fast
corner than a neighbour with the same tree would ask for, which is why the
RAM units need so many.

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
   * - Input to output, minimum delay
     - 113.8 ps (5% and 20 ps)
     - At each corner, without clock latency: the hold uncertainty and up to
       5% of the period of skew between the two neighbours' registers
   * - Gated clock output (``gclk``)
     - no hold check
     - A clock for its user's registers, whose hold is checked against that
       tree
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     - A typical neighbour

The reset ``rst_n`` is a false path in synthesis and in layout up to clock tree
synthesis, because before placement it is one unbuffered net to every control
register. Placement buffers it like any wide net, and ``pnr/time_reset.tcl``
then takes the false path back, so the reset is timed at both corners, with its
port delays, from the clock tree to the final report. That also takes the reset
out of the input-to-output minimum delay, so the same script sets it again for
the reset's paths to the outputs.

Results
-------

The table gives the latest run of each unit that had failed layout or had not
been laid out, each by ``make build/pnr/UNIT.result`` with ``PNR_CORES=2`` (the
receive adapter with ``BUILD=build/rx3``, while the proof of its run before
was still going). The machine was shared with other runs, so the minutes
(layout and proofs together) are only a rough guide. Slack is the worst of
each check, in ps, on the extracted wires. The area is that of the cells and
macros, and the utilization its share of the core. The units that passed
before were not run again with the settings below.

.. list-table::
   :header-rows: 1
   :widths: 16 8 6 11 11 11 5 16 6 10

   * - Unit
     - Cells
     - Macros
     - Area (um2), utilization
     - Setup WC, BC
     - Hold WC, BC
     - DRC
     - Proof
     - Minutes
     - Result
   * - ``tro_clock_gate``
     - 8
     - 0
     - 2, 5%
     - 190.6, 272.8
     - 60.1, 41.3
     - 0
     - equivalent
     - 1.2
     - pass
   * - ``ram_sp_hold``
     - 7,952
     - 8
     - 13,208, 27%
     - 751.9, 864.0
     - 3.8, 19.5
     - 0
     - equivalent
     - 5.2
     - pass
   * - ``ram_1r1w_deskew``
     - 9,441
     - 8
     - 3,223, 25%
     - 367.1, 858.4
     - 13.5, 16.8
     - 0
     - equivalent
     - 2.4
     - pass
   * - ``tro_esc_queue``
     - 77,260
     - 8
     - 20,497, 33%
     - 47.8, 291.3
     - 41.4, 7.4
     - 0
     - equivalent
     - 26.4
     - pass
   * - ``tro_rx_adapter``
     - 65,712
     - 32
     - 16,466, 27%
     - 76.8, 318.4
     - 22.6, 2.1
     - 0
     - equivalent
     - 19.9
     - pass
   * - ``tro_flit_store`` (reduced)
     - 45,657
     - 24
     - 42,833, 42%
     - 137.9, 553.5
     - 51.9, 12.0
     - 0
     - equivalent
     - 19.4
     - pass
   * - ``tro_soft_rx``
     - 41,282
     - 0
     - 5,646, 47%
     - 45.8, 348.2
     - 36.3, 11.2
     - 0
     - undecided
     - 34.5
     - fail, known

The clock gate and the two RAM units were laid out before paths from an input
straight to an output had their own minimum delay. That delay changes nothing
for them: the RAM units have no such path, and the clock gate's only one ends
at ``gclk``, which has no hold check.

The flit store keeps the flow's own macro placement, which turned two of its
24 macros by 180 degrees and flipped three top to bottom, and still routed
without a violation.

The earlier attempts with these settings were as follows. With its macros on the
0.432 um grid the deskew RAM ended routing with 3,211 violations, and with the
flow's hold repair alone it then missed hold by 45.5 ps. The soft hold RAM
overflowed global routing twice, with the macro placer's placement and with
the macro columns and pins on all four edges. The escalation queue missed hold
by 134.2 ps on ``s_esc_req`` to ``s_esc_refuse`` under the port clock, then by
101.4 ps on ``rst_n`` to ``s_esc_refuse`` while the reset still lost its
minimum delay in ``pnr/time_reset.tcl``. The receive adapter missed hold by
14.8 ps on ``rst_n`` to ``lock_lost`` before the minimum delay, and then by
0.6 ps on a path from a register to an output.

Hold buffers make up most of the cells of these units. The escalation queue
has 22,273 cells after synthesis and 77,260 after layout, the receive adapter
20,495 and 65,712, the deskew RAM 2,078 and 9,441. Nearly all of them pad
paths between registers and ports at the fast corner, where the port clock's
one latency is far later than the tree (see the port clock above).

For the soft receive unit the routed netlist was proved equal to the
synthesized one register by register. Every proof that involves the RTL ended
without an answer: from power-up, of the routed and of the synthesized netlist
in the run above, and from the reset, of both, run separately on the same
netlists with the jobs that the runner now writes, each for its 1,200 s. The
step from the RTL to the synthesized netlist is the one left open. The switch
scheduler at its reduced size was not laid out again.

Units and sizes
---------------

Every unit of ``syn/synth.mk`` under 40,000 cells at full size is laid out
whole. A larger unit is laid out at the layout sizes of the parameter table in
the interface specification where its RTL takes them as parameters. The units
without such parameters are not laid out, and ``make pnr`` lists them as
skipped with their reason. The cell counts below are those of ``make synth``
at full size.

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
     - 20,495, 10,497 and 34,314 cells
   * - ``tro_multipath_sched``, ``tro_path_manager``, ``tro_esc_queue``,
       ``tro_soft_rx``
     - whole
     - 6,344 to 32,936 cells
   * - ``tro_csr``
     - ``PATHS=2 BUNDLES=1``
     - 41,349 cells at full size
   * - ``tro_switch_sched``
     - ``PATHS=2 BUNDLES=1 SLOTS=64``
     - 78,396 cells at full size
   * - ``tro_flit_store``
     - ``PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32``
     - 220,463 cells at full size
   * - ``tro_hard_decoder``
     - not laid out
     - 102,818 cells and no size parameter
   * - ``tro_link_rx``
     - not laid out
     - 40,510 cells and no size parameter
   * - ``tro_link_tx``
     - not laid out
     - 62,095 cells and no size parameter
   * - ``tro_soft_decoder``
     - not laid out
     - 366,698 cells and no size parameter
   * - ``tro_top``
     - not laid out
     - At the layout sizes it still holds two hard decoders and a soft
       decoder, so it is covered unit by unit

The hard decoder, link receive, link transmit and the soft decoder fix their
sizes by the 64x64 code block and the 400-byte frame, which no parameter
scales. To lay them out whole, a parameter for the number of rows in flight
(hard decoder), for the frame buffers and the window of 64 (link receive and
transmit) or for the number of SISO units (soft decoder) would be needed, or
a layout run that takes over 40,000 cells in one piece.
