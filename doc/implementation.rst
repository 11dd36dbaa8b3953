=============================
Malkoha-HN implementation
=============================

1 Builds
========

The slice is implemented on ASAP7 with one clock, ``clk``, at 384 MHz. Two
builds of the same RTL are taken through the implementation flows. The full
configuration is synthesized and timed at the slow corner. The reduced build
(define ``MHN_CFG_PNR``) is small enough to be placed and routed on every
release, and its routed netlist is checked for equivalence with the RTL under
the settings of section 5.

The builds are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Build
     - Sets x ways
     - Trackers
     - Victim entries
     - Directory macros
     - Make target
   * - Full
     - 2048 x 16
     - 64
     - 64
     - 8 banks, each 3 of 256 x 256 and 4 of 256 x 34 (56)
     - ``make synth``
   * - Reduced
     - 256 x 16
     - 16
     - 16
     - 2 banks, each 15 of 128 x 64 (30)
     - ``make pnr``

The programs behind each step, and their versions, are listed in
``tools/README.rst``. Both targets run outside continuous integration.

2 Constraints
=============

2.1 Clock and ports
-------------------

``syn/mhn_top.sdc`` holds the constraints of both builds. Times are in
picoseconds, the unit of the ASAP7 libraries. The clock has a period of
2604 ps, with an uncertainty of 30 ps for setup and 10 ps for hold.

Every port except the clock has a separate minimum and maximum delay, given
as a share of the period in the table below. A maximum input delay is the
time the sender spends before the slice boundary, and a maximum output delay
is the time the receiver needs after it. A path that crosses the slice from an
input to an output without a register therefore gets 20 % of the period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
   * - Mesh channels, AXI4 master, straps, ``irq_err``
     - 40 %
     - 10 %
     - 40 %
     - 0 %
   * - APB4 registers
     - 30 %
     - 10 %
     - 30 %
     - 0 %
   * - ``rst_n``
     - 40 %
     - 10 %
     - (input only)
     - (input only)

Inputs are driven by a ``BUFx2_ASAP7_75t_R`` cell and outputs carry a load of
2 fF.

2.2 Exceptions
--------------

The constraints contain two exceptions, each with its reason in the table
below.

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
     - Held
   * - False path from ``rst_n``
     - The reset input is asynchronous and reaches only the reset
       synchronizer, whose first stage takes the crossing.
     - Always
   * - False path to every asynchronous clear and preset pin
     - Before placement the synchronized reset is one unbuffered net of over
       10,000 loads. Its recovery and removal checks would otherwise be judged
       on that net, and synthesis would treat the whole clock as missed.
     - Until clock tree synthesis. ``syn/time_resets.tcl`` takes the
       exception back before that step, so recovery and removal are timed on
       the buffered reset net in every later step and in the final report.

3 Synthesis of the full configuration
=====================================

3.1 Running
-----------

``make synth`` synthesizes ``mhn_top`` from ``rtl/mhn_top.f`` with
``syn/mhn_top.sdc`` against the RVT cells of the slow corner (SS, 0.63 V,
100 C) and the RAM macros. It writes the netlist, the cell and register
reports and ``flops.txt`` into ``build/synth/mhn_top/``. Yosys then reads the
same file list through ``read_slang``, keeps each unit instance of the top as
one module and counts its flip-flop cells with ``stat``
(``syn/flop_stat.tcl``, output in ``build/synth/yosys/``).

``build/synth/summary.txt`` puts both counts side by side for each unit
instance. The target fails if either count is missing or above 28,000, if
Yosys cannot read the design, or if the setup slack of the layout estimate is
negative.

The flip-flop count of synthesis is read from its register record: each
register cell is counted once, and bits that synthesis merged or removed are
not counted. Flip-flops inside the RAM macros are not counted by either tool.

3.2 Results
-----------

The table below gives the figures measured by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - State
   * - Flip-flops outside the macros, register record of synthesis
     - at most 28,000
     - 26,034
     - met
   * - Flip-flops outside the macros, Yosys ``stat``
     - at most 28,000
     - 26,730
     - met
   * - Worst setup slack at the slow corner, layout estimate of synthesis
     - at least 0 ps
     - +72 ps
     - met
   * - Worst setup slack at the slow corner, ideal clocks, wires by fan-out
     - (reported only)
     - -978 ps
     - before any repair
   * - Cells
     - (reported only)
     - 244,310
     -

The flip-flops of each unit instance are given in the table below, with the architecture's budget
for the units inside each instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Register record
     - Yosys
     - Budget
   * - ``u_trk`` (trackers, ``mhn_haz``, ``mhn_binv``, CompAck table)
     - 10,675
     - 11,316
     - 9,900
   * - ``u_dir`` (pipeline, retire table, ``mhn_vic``)
     - 6,486
     - 6,486
     - 6,300
   * - ``u_dat`` (with ``mhn_amo``)
     - 5,483
     - 5,488
     - 5,100
   * - ``u_axi``
     - 1,408
     - 1,408
     - 1,600
   * - ``u_snp``
     - 911
     - 955
     - 1,000
   * - ``u_req_in``
     - 605
     - 605
     - 500
   * - ``u_csr``
     - 464
     - 470
     - 800
   * - ``u_rst_sync``
     - 2
     - 2
     -
   * - Total
     - 26,034
     - 26,730
     - 26,700

The slice meets the target, while the trackers, the directory with the victim directory, the data
buffer and the intake are above their unit budgets. Three changes brought the count down from
28,137 (register record) and 28,834 (Yosys). Each tracker keeps its opcode and a two-bit flow
variant in place of its flow fields and keeps the progress of an atomic in spare bits of its state,
which saved 1,088. The round-robin arbiters keep their last grant as a pointer instead of a mask,
which saved 504, 477 of them in ``u_trk``. The atomic ALU writes its results straight into the
buffer lines instead of into its own window registers, and each buffer line keeps one
write-pending bit, which saved 511 in ``u_dat``. The line store of the data buffer (16 beats of 256
bits with byte valids) takes 4,624 of ``u_dat``, so its budget cannot be met while the lines stay
in flip-flops.

The slack by ideal clocks is measured before timing repair and without a
clock tree, so only the slack of the layout estimate is judged. The
unrepaired figure is listed because it shows the longest logic. The latest path
of the layout estimate runs from the phase register of a tracker to the
chain link of a CompAck entry in ``u_trk``.

4 Layout of the reduced build
=============================

4.1 Running
-----------

``make pnr`` runs four steps on the reduced build and writes
``build/pnr/summary.txt``:

1. Synthesis of ``mhn_top`` with ``MHN_CFG_PNR``, against the slow-corner
   libraries of the flow and without the cells that the flow bars from use.
2. The stock OpenROAD-flow-scripts flow from ``$FLOW_HOME``, with the router
   in place of OpenROAD and the netlist of step 1 as ``SYNTH_NETLIST_FILES``,
   up to the final report and GDS. ``syn/config.mk`` sets the platform, the
   corners WC and BC, the 256 x 256 macros with a halo of 2 um, and the hooks
   ``syn/time_resets.tcl`` and ``syn/corner_slack.tcl``.
3. An equivalence check of the routed netlist (``6_final.v``) against the
   RTL, with the macros compared at their pins and the settings of
   section 5.
4. A simulation of the synthesized netlist from unknown state with the cell
   models of the PDK (``dv/gate/tb_mhn_gate.sv``). All inputs are idle, reset
   is held for 8 cycles, and every control output must be known (0 or 1) in
   each of the 512 cycles after reset is released. The control outputs are
   the valid and ready signals of every channel, ``apb_pready`` and
   ``irq_err``.

The target fails if any step fails or cannot run, if the router leaves a DRC
violation or a wiring fault, if any setup or hold slack at either corner is
negative or missing, or if the equivalence check ends without a proof.

4.2 Results
-----------

The table below gives the figures measured by ``make pnr`` on the current RTL,
with every step in one run. Slacks are taken after extraction of the routed
design.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - State
   * - Synthesized cells and registers
     - (reported only)
     - 126,775 and 15,887
     -
   * - Router DRC violations
     - 0
     - 0
     - met
   * - Wiring faults (opens, dead ends)
     - 0
     - 0
     - met
   * - Setup slack, WC (SS, 0.63 V, 100 C)
     - at least 0 ps
     - +105.33 ps
     - met
   * - Hold slack, WC
     - at least 0 ps
     - +50.54 ps
     - met
   * - Setup slack, BC (FF, 0.77 V, 25 C)
     - at least 0 ps
     - +300.73 ps
     - met
   * - Hold slack, BC
     - at least 0 ps
     - +13.27 ps
     - met
   * - Equivalence of the routed netlist
     - proved
     - proved, with the control rule off (section 5)
     - met
   * - Control outputs known after reset from unknown state
     - all 13, in each of 512 cycles
     - all 13 known
     - met
   * - Design area (cells and macros), die
     - (reported only)
     - 29,468 um2 at 42 % utilization, die 266.56 um x 266.56 um
     -

The layout took 13 minutes on 8 cores, and the whole of ``make pnr`` about
20 minutes.

5 Equivalence check settings
============================

The reference is the RTL itself, read flat without any optimization.
Registers may be merged or copied, and the check is one-way: every power-up
state of the netlist must act as some power-up state of the RTL. The
assumptions that narrow the claim are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Both designs start with ``rst_n`` low for 4 cycles.
     - Synthesis takes the reset to be asserted at power-up, and the slice is
       specified to be reset before use.
   * - A clock edge never meets the release of an asynchronous clear.
     - The clear pins are released by the reset synchronizer, and their
       recovery and removal checks are timed in layout (section 2.2).
   * - An unknown value of the RTL may take any value in the netlist.
     - Applied only where the reader of the reference finds one (an index
       that can pass the end of an array, or an ``x`` constant). The reduced
       build has two such findings, one index and one constant.
       ``build/pnr/summary.txt`` states whether the assumption was used.
   * - The control rule is off. In its place the controls of the netlist must
       be plain: every clock pin is reached from ``clk`` through buffers and
       clock gates alone, and every clear and preset pin from ``rst_n`` or
       from the last stage of the reset synchronizer through buffers and
       inverters alone.
     - See below.

The control rule requires every register that drives a clock or clear pin of
the netlist to have a partner of the same polarity in the RTL. The flip-flops
of the netlist have an inverted output only (``DFFHQN`` and ``DFFASRHQN``), and
their library state is that inverted value, so each of them holds the
complement of its RTL register. The last stage of the reset synchronizer,
which drives every clear and preset pin, therefore has no partner of its own
polarity, and with the rule on the whole-block check ends without an answer.
The only ASAP7 flip-flop with an asynchronous clear (``DFFASRHQNx1``) is of
this kind, and no synthesis setting was found that makes single registers
hold the true value, so the cause could not be removed in the flow of this
build.

With the rule off, a pulse that the netlist adds on a clock or clear net is
not looked for. The plain form required instead leaves no gate on the clear
nets other than buffers and inverters, and the reduced build has no clock
gates. No two paths of one signal can meet on these nets, so such a pulse
could come only from timing, and recovery and removal of the clear pins are
timed in layout. A netlist in which a clear passes through any other gate is
refused by the check.

The macros are compared at their pins only.

6 Known issues
==============

The open points of the implementation flows are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Issue
     - Effect
   * - The control rule of the equivalence check is off (section 5).
     - A pulse that the netlist adds on a clock or clear net is not looked
       for. The plain form of the controls is checked in its place.
   * - Without the reset setting of section 5 an earlier check reported
       differences (at a directory macro enable and at ``m_axi_arvalid``), in
       the synthesized netlist as well as the routed one.
     - The claim holds only from reset. The input sequences of these
       differences, replayed in simulation from reset, gave the same outputs
       in RTL and netlist, also from random start states of the netlist.
   * - Unknown values in the RTL (an index that can pass the end of an array in
       ``mhn_dat`` and ``mhn_req_in``, and an ``x`` constant).
     - The equivalence check lets these values take any value in the
       netlist (section 5).
   * - The synthesized netlist is not yet run through a top-level test.
     - Only the reset check from unknown state runs on the netlist.
   * - The minimum output delay is 0 % of the period on every output.
     - Hold at the receiving side is not budgeted beyond the clock
       uncertainty.
