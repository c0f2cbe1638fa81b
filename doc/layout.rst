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
       against the RTL, with memory macros compared at their pins

A unit passes when every signal net with two or more pins has wires, the
detailed router reports no DRC violation, the worst setup and hold slack are
zero or more at both corners, and the equivalence checker proves the routed
netlist equal to the RTL. A unit with a path that no clock or port delay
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
       of the 1R1W register file get 8 um, because all its pins sit on one
       edge at 0.144 um pitch.
   * - ``PLACE_PINS_ARGS``
     - flow default
     - The units whose port bits outnumber the pin places of the default
       core (the path manager with 14,195 and the escalation queue with
       18,596) take a pin on every track and a core sized for the pins
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 10 ps each
     - The repairs see estimated wires, the final timing extracted ones
   * - ``PRE_CTS_TCL``
     - ``pnr/time_reset.tcl``
     - Times the reset from the clock tree on, see below

Constraints and port budget
---------------------------

Layout uses the unit constraints of synthesis (``syn/tro_unit.sdc``) as they
are, so a unit is timed against the same budget in both. The clock is 533 MHz
(1,876 ps). Port delays refer to a virtual clock of the same period, because a
neighbouring unit launches and captures them at its own registers. From the
floorplan on, that virtual clock takes the arrival of the unit's own clock tree
at its registers as its latency, so a port is timed against a neighbour with a
tree like this one. The earliest arrival is its early latency and the latest
its late one, so a path from an input straight to an output is checked for
hold against the whole spread of the tree. Each port has a separate maximum
and minimum delay.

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
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     - A typical neighbour

The reset ``rst_n`` is a false path in synthesis and in layout up to clock tree
synthesis, because before placement it is one unbuffered net to every control
register. Placement buffers it like any wide net, and ``pnr/time_reset.tcl``
then takes the false path back, so the reset is timed at both corners, with its
port delays, from the clock tree to the final report.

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
     - 16 and 8 macros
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
