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

``syn/mhn_top.sdc`` holds the constraints of both builds. ``make synth``
reads it directly, and the reduced build takes it from its layout config for
synthesis and every layout step. Times are in picoseconds, the unit of the
ASAP7 libraries. The clock has a period of 2604 ps (384 MHz), with an
uncertainty of 30 ps for setup and 10 ps for hold.

Every port except the clock has a separate minimum and maximum delay, given
in the table below. A maximum input delay is the time the sender spends before
the slice boundary, and a maximum output delay is the time the receiver needs
after it. A path that crosses the slice from an input to an output without a
register therefore gets 20 % of the period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
   * - Mesh channels, AXI4 master, straps, ``irq_err``
     - 40 % (1041.6 ps)
     - 32 ps
     - 40 % (1041.6 ps)
     - 0 ps
   * - APB4 registers
     - 30 % (781.2 ps)
     - 32 ps
     - 30 % (781.2 ps)
     - 0 ps
   * - ``rst_n``
     - 40 % (1041.6 ps)
     - 32 ps
     - (input only)
     - (input only)

The minimum input delay is the earliest that a sending flop can change its
output. It is the clock-to-output of ``DFFHQNx1_ASAP7_75t_R`` in the fast-corner
(BC) library that the layout reads, clock to ``QN`` falling, at the smallest
input slew and load of its table (5 ps and 0.72 fF), which is 32.2 ps and is
rounded down to 32 ps. At a light load of 2.88 fF the same arc takes 42 ps. The
sender's clock is taken to reach its flop with no insertion delay and no wire
is counted between the blocks, so the figure is the sender's fastest change at
the port. The slice's own clock reaches its flops through the propagated clock
tree, and hold at every input is checked against that insertion delay in full.
Not covered are a sender whose clock runs ahead of the slice's clock port,
beyond the 10 ps hold uncertainty, and a faster sending cell (the LVT and SLVT
flops of ASAP7, which neither build uses). ``rst_n`` carries the same figure,
but it is a false path (section 2.2), so neither of its delays times a path.
Its release is taken by the reset synchronizer, whose clears are timed for
recovery and removal in layout.

Inputs are driven by a ``BUFx2_ASAP7_75t_R`` cell, whose delay into the load of
the port is added to both input delays, and outputs carry a load of 2 fF.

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

The table below gives the figures measured by ``make synth`` on the full configuration with
home-side stashing, on the RTL of commit ``439d1a3``. The slice has the banked directory (eight
banks of 256 rows) and the line store of the data buffer in register-file macros. Section 3.4
gives the earlier runs on the stash RTL and what changed between them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - State
   * - Flip-flops outside the macros, register record of synthesis
     - at most 28,000
     - 24,568
     - met
   * - Flip-flops outside the macros, Yosys ``stat``
     - at most 28,000
     - 25,593
     - met
   * - Flip-flops freed by the register-file line store, Yosys ``stat``
     - at least 2,500 (architecture, section 16.1)
     - 3,207, measured before stashing and not repeated (section 3.5)
     - met
   * - Worst setup slack at the slow corner, layout estimate of synthesis
     - at least 0 ps
     - +6 ps
     - met
   * - Worst setup slack at the slow corner, ideal clocks, wires by fan-out
     - (reported only)
     - -1,846 ps
     - before any repair
   * - Cells
     - (reported only)
     - 223,743
     -

The flip-flops of each unit instance are given in the table below, with the Yosys count of the
last run before stashing and the architecture's budget for the units inside each instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Register record
     - Yosys
     - Yosys before stashing
     - Budget
   * - ``u_trk`` (trackers, ``mhn_haz``, ``mhn_binv``, CompAck table)
     - 11,092
     - 12,053
     - 11,484
     - 9,900
   * - ``u_dir`` (pipeline, retire table, ``mhn_vic``)
     - 7,209
     - 7,209
     - 7,209
     - 7,200
   * - ``u_dat`` (with ``mhn_amo``)
     - 2,630
     - 2,643
     - 2,635
     - 5,100
   * - ``u_axi``
     - 1,408
     - 1,408
     - 1,408
     - 1,600
   * - ``u_snp``
     - 1,056
     - 1,101
     - 955
     - 1,000
   * - ``u_req_in``
     - 605
     - 605
     - 605
     - 500
   * - ``u_csr``
     - 561
     - 567
     - 470
     - 800
   * - ``u_rst_sync``
     - 2
     - 2
     - 2
     -
   * - Top level (registered slice index)
     - 5
     - 5
     - 0
     -
   * - Total
     - 24,568
     - 25,593
     - 24,768
     - 27,600

The budgets are those of the architecture with the banked row array (``mhn_dir`` pipeline 3,100 and
``mhn_vic`` 4,100, the channel registers of 1,500 being spread over the units). The slice meets the
target by 2,407 flip-flops (Yosys), while the trackers, the intake, the snoop engine and, by 9, the
directory are above their unit budgets. In ``u_trk`` Yosys counts 961 more than the register
record (641 before stashing), because its FSM pass recodes four registers of every tracker as
one-hot. The phase takes eleven bits in place of four, the re-install state and the stash stage
six each in place of three, and the flow variant four in place of two.

Eight flip-flops of ``u_dat`` and eight of ``u_snp`` are not part of stashing (section 3.3). The
data buffer keeps two bits per line for the kind of data that a line is reserved for, in place of
one operand bit, and the snoop engine keeps one bit per job slot for a snoop that allows data.

3.3 Flip-flops of home-side stashing
------------------------------------

Stashing added 483 flip-flops by the register record and 804 by Yosys, in three units. The five
of the registered slice index in the top level (section 3.4) are not counted here. The
registers are listed in the table below. The only state added to each tracker is its 3-bit stash
stage. The target, the requester and the TxnID of an accept are kept in registers that the tracker
already had.

.. list-table::
   :header-rows: 1

   * - Instance
     - Registers added
     - Register record
     - Yosys
   * - ``u_trk``
     - Stash stage of each tracker (3 x 64), output register of the offers (valid, tracker,
       target and line, 50) and the pointer of their round-robin pick (7)
     - +249
     - +569
   * - ``u_snp``
     - Held offer (49), an open bit per tracker (64), answer register (16), offer state, room,
       turn and SNP out select (5), and the three counter pulses
     - +137
     - +138
   * - ``u_csr``
     - Offer, accept and decline counters (3 x 32) and ``CTRL.STASH_EN``
     - +97
     - +97
   * - Total
     -
     - +483
     - +804

Of the 569 in ``u_trk`` by Yosys, 320 come from its one-hot recoding. The tracker, target and line
of an offer are registered twice, 49 bits in the output register of the trackers and 49 in the
held offer of the snoop engine.

3.4 Timing
----------

The slack by ideal clocks is measured before timing repair and without a clock tree, so only the
slack of the layout estimate is judged. The unrepaired figure is listed because it shows the
longest logic. In the run of section 3.2 the latest path runs from a bit of the D1 stage
register of the directory (``u_dir.op_d1``) to the victim choice that D3 registers
(``u_dir.u_vic.choice_d3``), with 6 ps to spare. The RTL of the directory is the same as in the
third run below, which met the clock by 51 ps, so the slack of this path moved with the estimate,
not with its logic.

Three earlier runs of ``make synth`` were made on the stash RTL. The first, on commit ``8720575``
with the trackers in their earlier files, met the clock by 32 ps. Its latest paths are given in
the table below, four between registers and the latest of each kind that touches a port.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack
   * - ``u_dir.u_retire.active_set``
     - ``u_dir.op_d0`` (``src_id`` of the request)
     - +32 ps
   * - ``u_dir.op_d0``
     - ``u_dir.u_vic.choice_d3``
     - +42 ps
   * - ``opcode_q`` of tracker 15
     - ``phase_q`` of tracker 23
     - +44 ps
   * - ``opcode_q`` of tracker 15
     - ``phase_q`` of tracker 36
     - +51 ps
   * - ``u_req_in.intake_flit``
     - ``req_in_ready``
     - +56 ps
   * - ``dat_in_flit``
     - ``u_dat.u_read.u_r_skid.main_data``
     - +101 ps
   * - ``apb_paddr``
     - ``apb_prdata``
     - +153 ps

The first path passes through stash logic of the trackers at two points. The retire table sends the
set and way of an entry that it found uncorrectable as the lost-entry pulse, and every tracker
compares them with its lock in the same cycle (``lost_hit``). The Evict of a declined write stash
is asked for only while no re-install is due, so ``lost_hit`` now reaches the lookup request of the
tracker (``evict_want`` in ``lookup_prio``) and from there the lookup arbiter of the 64 trackers.
Before stashing the lookup request was read from registers alone. After the grant, the lookup port
selects the stash target of the granted tracker and then its bit of the offline mask
(``stash_go``), which chooses ``src_id`` and the opcode of the request that D0 registers. The
netlist keeps no names inside the path, so the route is inferred from the RTL, from the endpoint (a
bit of ``src_id``) and from the shape of the path, a long chain of the arbiter followed by twelve
levels of select logic after the buffers of the grant. The third and fourth paths run from the
opcode of one tracker to the phase of another. The opcode now reaches the lookup request through
``lost_hit``, because a write stash that is making its Evict takes no re-install, which is the
likely route. The path that was latest before stashing, through the victim compare and the PLRU
walk to ``u_vic.choice_d3``, now has 42 ps to spare (21 ps before).

Two further syntheses on copies of the RTL, each with one stash term taken out, show how the
latest paths move. They ran with the same libraries, constraints and layout estimate as ``make
synth``, but not through a make target, and the changed lines are not a design change. The
results are given in the table below.

.. list-table::
   :header-rows: 1

   * - Copy
     - Four latest paths between registers
     - Path from ``strap_slice_idx`` to ``req_in_ready``
   * - As committed (section 3.2)
     - +32 to +51 ps, as listed above
     - not among the four latest between ports (the last +184 ps)
   * - ``stash_go`` from ``CTRL.STASH_EN`` alone
     - +59 to +81 ps, the latest from the retire table to the state of a tracker, none to
       ``op_d0``
     - -28 ps
   * - Evict request without ``lost_hit``
     - +75 to +106 ps, the latest from ``op_d2`` to ``u_vic.second_refill_index_d3``, none from
       the retire table
     - +13 ps

Without either term the latest path between registers gained 27 ps or 44 ps. The gains are of
the same order as the movement of paths that the changed lines do not touch. The path from the
straps through the intake to ``req_in_ready`` holds no stash logic, yet its estimate moved by over
200 ps between these three netlists, and the third path of the committed run (+44 ps) was not
among the four latest of the first copy. The cost of each term therefore cannot be told apart from
the spread of the estimate, but both terms lie on the latest path, and a move of this size is
larger than the 32 ps margin, which is listed in section 6.

The second, on commit ``11adde4``, which splits the logic of the trackers into more modules,
counted the same 24,547 and 25,572 flip-flops but missed the clock by 22 ps by the layout estimate.
Its latest path ran from ``strap_slice_idx`` through the address check of the intake
(``check_fail``, ``decision`` and ``intake_fire``) to ``req_in_ready``, a path between ports that
holds no stash logic and gets 20 % of the period. Two changes of the RTL followed in commit
``267a815``. The address check now takes a copy of the slice index registered in the top level,
because the strap is static out of reset and REQ opens only after the scrub. The Evict request
waits on the registered re-install state instead of ``reinstall_idle``, which held the lost-entry
compare, because a lost entry is masked while the Evict is due and both forms agree. The third
run, on commit ``267a815``, met the clock by 51 ps. Its latest path ran from the stash stage of a
tracker (``u_stash.stage_q``) to a bit of the source of the lookup that D0 registers
(``u_dir.op_d0``). It is the Evict request of a declined write stash, which picks the opcode and
source of the granted lookup after the arbiter of the 64 trackers.

The bank select and read mux were timed on the netlist of the last run before stashing, with
ideal clocks and wires estimated from the area, before repair. The read path from a macro output
(218 ps clock-to-output in the 256 x 256 macro) through the bank mux to ``read_row_d2`` arrives at
477 ps, with 2,064 ps to spare. The bank select from ``op_d1`` to ``read_row_d2`` has 1,287 ps to
spare and the read enable from ``op_d0`` to the macros 1,038 ps. The D4 write address from
``set_d4`` to the macro address pins misses by 218 ps before repair, because one unsized gate
drives the 16 address loads of a bank. These four figures come from the timing report of synthesis
on the netlist, not from a make target, and only the layout estimate above covers them after
repair.

3.5 Earlier changes
-------------------

The figures of this section were measured by ``make synth`` before stashing. The same run on the
slice with the line store in flip-flops counted 27,276 flip-flops by the register record and
27,975 by Yosys (5,842 in ``u_dat``), with +40 ps by the layout estimate, so the register files
free 3,212 and 3,207.

The line store took 4,096 data flip-flops out of ``u_dat``, which the six ``fakeregfile_32x46``
macros now hold. The byte valids and full bits (528) stay in flip-flops, because every write's mask
comes from them. Against the 4,096, the output registers of AXI W and DAT out, the 128-bit old
window and the held result of the atomic, the run register and the read arbiter add about 890.
The architecture estimated about 900 and asked for at least 2,500 freed.

The two-entry skid buffer of the AXI R path, which keeps RREADY in a register, added 289
flip-flops to ``u_dat``, and the hold of a dropped lock for ``LOST_WATCH`` cycles added a watch
flag and a three-bit count to every tracker and CompAck entry. Together they took the slice to
28,295 by Yosys (27,596 by the register record), over the target. Two changes in the trackers
took 320 out of it, by both counts. Each tracker keeps its woken flag, the slot that it waits for
and the count of its lock watch in one three-bit register, because each value is needed only in
its own span: the woken flag from the sending of a lookup or re-install to its answer, the slot
from a WAIT to its CLEARED, and the count while a finished tracker hides its lock. This saved 256,
four per tracker. The CompAck entries share one register in the same way between the woken flag
of a re-install in flight, the slot of a parked re-install and the watch count, which saved 64.
The skid buffer holds no duplicate. Its main register is the former read register, and the
header and DBID of a beat cannot be looked up again at the head, because the tracker may have
handed over by then.

The banked array added 723 flip-flops to ``u_dir`` against the single-port pipeline (6,486). The
new D3 row register holds 767, the operation cancelled behind a corrected row 67, the second free
and refill candidates and the register of the commit ahead 15, and the queue of uncorrectable rows
56 more than the single queued row before. Against that, the stage registers hold 116 fewer, the
D1 victim match 57 fewer and the slot busy bits 8 fewer.

The first build of the banked array counted 28,087 by Yosys (27,391 by the register record, 7,459
in ``u_dir``), over the target, and four changes in the directory took 250 out of it. The fields
that only one kind of operation uses (the opcode and source of a lookup, the state of a
re-install, the slot, location and owner flag of a clear, the core of a purge) share one 21-bit
field, which saved 145 over the four stage registers and the cancel register. The queue of
uncorrectable rows keeps its three rows in shifting slots instead of a four-entry FIFO, which saved
32. The victim match registered in D1 is kept as an index, because no two entries that are not free
hold one line, which saved 57. The back-invalidation busy bits are read in D3, where a start by
the operation ahead already shows, instead of being sampled in D2 beside a start register, which
saved 16.

Earlier savings in other units are unchanged. Each tracker keeps its opcode and a two-bit flow
variant in place of its flow fields and keeps the progress of an atomic in spare bits of its state,
which saved 1,088. The round-robin arbiters keep their last grant as a pointer instead of a mask,
which saved 504, 477 of them in ``u_trk``. The atomic ALU writes its results straight into the
buffer lines instead of into its own window registers, and each buffer line keeps one
write-pending bit, which saved 511 in ``u_dat``.

4 Layout of the reduced build
=============================

4.1 Running
-----------

The reduced build is described by two files: ``syn/config.mk`` for the stock
OpenROAD-flow-scripts flow and ``syn/mhn_top.sdc``. The config names the top,
the define ``MHN_CFG_PNR``, the SDC, the ASAP7 platform with the corners WC and
BC, the ``fakeram7_128x64`` RAM macros of the directory and the
``fakeregfile_32x46`` register files of the data buffer with a halo of 2 um,
four cores, and two hooks. ``syn/time_resets.tcl`` times the clear pins before clock tree
synthesis (section 2.2), and ``syn/final_report.tcl`` writes whether every
net is routed, the worst and total slack at each corner after extraction, and
the worst setup and hold path at each corner of those that start at an input
port and of those that end at an output port.
The simulation models of the macros are ``rtl/macros/fakeram7_128x64.sv`` and
``rtl/macros/fakeregfile_32x46.sv``.

``make pnr`` runs the steps below and fails if any of them fails or cannot
run. The programs behind them are given in ``tools/README.rst``.

1. Synthesis of ``rtl/mhn_top.f`` against the slow-corner libraries of the
   config, without the cells that the flow bars from use
   (``build/pnr/synth/mhn_top.v``).
2. The stock flow from ``$FLOW_HOME`` up to the final report, with that
   netlist as ``SYNTH_NETLIST_FILES``.
3. ``syn/check_layout.py``, which reads the final report of step 2 and the
   router DRC report and writes ``build/pnr/summary.txt``. It fails on a
   missing report or section, a line that it cannot parse, an unrouted net, a
   DRC violation, negative setup or hold slack at either corner, or a port
   section with no timed path or with negative slack.
4. The equivalence check of the routed netlist (``6_final.v``) against the
   RTL, with the settings of section 5.
5. ``make gate``, which runs the tests of ``dv/gate/gate.list`` on the
   synthesized netlist of step 1, with the cell models of the PDK and the
   macro models, from unknown state.

The gate-level tests are listed in the table below. They are kept out of
``dv/tests.list`` because they need the netlist of ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``gate_reset``
     - All inputs idle, reset held for 8 cycles.
     - The valid and ready signals of every channel, ``apb_pready`` and
       ``irq_err`` (13 outputs) are known in each of the 512 cycles after
       reset is released.
   * - ``gate_traffic``
     - Two netlists behind the testbench crossbar, the test ``random`` of
       the RTL testbench (64 cores, 40 requests each, on 4 sets).
     - The scoreboard, the reference model and the protocol checks of the
       environment find no error, and every request completes.
   * - ``gate_stash``
     - Two netlists behind the testbench crossbar, the test ``stash_random``
       of the RTL testbench with the plusargs of ``top_stash_random_pnr``
       (a quarter of the requests stash requests, 70 % of the allowed offers
       accepted).
     - As for ``gate_traffic``, with the stash flows of the reference model
       and the requester checks of the stash rules.

``gate_traffic`` does not compare the directory contents at its quiet points,
because the netlist holds no directory row or victim entry by name. Data,
responses and the checks of the reference model run as on the RTL.

4.2 Results
-----------

The table below gives the figures of one run of ``make pnr`` with home-side stashing, on the
banked directory (two banks, each of 15 macros of 128 x 64) with the line store in six register
files of 32 x 46. The run was made from the default build folder at commit ``4c0eddf``, whose RTL
is that of commit ``439d1a3``, with the constraints of section 2. Slacks are taken after
extraction of the routed design.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - State
   * - Synthesized cells and registers
     - (reported only)
     - 99,670 and 14,215
     -
   * - Every net routed
     - yes
     - yes
     - met
   * - Router DRC violations
     - 0
     - 0
     - met
   * - Setup slack, WC (SS, 0.63 V, 100 C)
     - at least 0 ps
     - +55.56 ps
     - met
   * - Hold slack, WC
     - at least 0 ps
     - +42.46 ps
     - met
   * - Setup slack, BC (FF, 0.77 V, 0 C)
     - at least 0 ps
     - +306.65 ps
     - met
   * - Hold slack, BC
     - at least 0 ps
     - +11.16 ps
     - met
   * - Hold buffers inserted by timing repair, after clock tree synthesis and after global
       routing
     - (reported only)
     - 8,430 and 844, of which 8,901 are left in the routed netlist
     -
   * - Equivalence of the routed netlist
     - proved
     - proved, with the control rule off (section 5), the 36 macros compared
       at their pins
     - met
   * - ``gate_reset``: control outputs known after reset from unknown state
     - all 13, in each of 512 cycles
     - all 13 known
     - met
   * - ``gate_traffic``: random traffic on the netlist
     - no error
     - passed, 2,558 and 2,484 requests, 1,689 reads checked, 0 errors
     - met
   * - ``gate_stash``: random traffic with stash requests on the netlist
     - no error
     - passed, 1,438 and 1,647 requests, 416 offers (247 accepted, 169
       declined), 1,069 reads checked, 0 errors
     - met
   * - Design area (cells and macros), die
     - (reported only)
     - 26,833 um2 at 43 % utilization, 36 macros
     -

``gate_stash`` runs the test ``stash_random`` with the plusargs of ``top_stash_random_pnr``.

The worst paths that start at an input port or end at an output port are given in the table
below, one for each corner and check. Every row has a target of at least 0 ps, which the report
check of ``make pnr`` enforces.

.. list-table::
   :header-rows: 1

   * - Corner and check
     - Paths
     - Startpoint
     - Endpoint
     - Slack
   * - WC setup
     - from inputs
     - ``dat_in_flit[305]``
     - ``wdata_in[5]`` of ``u_dat.u_store.u_array.gen_tile[2]``
     - +86.62 ps
   * - WC setup
     - to outputs
     - ``strap_node_id[4]``
     - ``dat_out_flit[318]``
     - +87.18 ps
   * - WC hold
     - from inputs
     - ``strap_slice_idx[0]``
     - ``u_axi.werr_addr_q[6]``
     - +82.71 ps
   * - WC hold
     - to outputs
     - ``apb_penable``
     - ``apb_pready``
     - +148.53 ps
   * - BC setup
     - from inputs and to outputs
     - ``strap_node_id[4]``
     - ``dat_out_flit[318]``
     - +306.65 ps
   * - BC hold
     - from inputs
     - ``dat_in_flit[92]``
     - ``wdata_in[0]`` of ``u_dat.u_store.u_array.gen_tile[2]``
     - +18.75 ps
   * - BC hold
     - to outputs
     - ``apb_penable``
     - ``apb_pready``
     - +80.89 ps

Before repair, 2,796 endpoints missed hold after clock tree synthesis, the worst by 228 ps. On the
worst input paths of the table the clock reaches the capturing pin 158 ps (BC) and 260 ps (WC)
after the clock port, and the write pins of the register files have a hold time of 50 ps. The
repair therefore delays many paths from the inputs and into the register files, and its buffers
also lie on the setup paths through them. The worst setup path at WC runs from the
atomic unit (``u_dat.u_amo``) to ``wdata_in[17]`` of ``gen_tile[1]`` through 11 hold buffers.
The straps reach ``dat_out_flit`` without a register, and the buffers that the repair put on the
strap nets ahead of their register endpoints (nine on the path of the table) take about 340 ps
at WC of the 20 % of the period that this path gets.

The times of the run are listed in the table below. The machine had eight cores, with the router
set to four and other work using the rest, so the wall times are only a guide.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - Synthesis
     - 41 s
   * - Flow up to the final report, 4 cores
     - 262 s
   * - Equivalence check of the routed netlist
     - 81 s
   * - Gate-level tests (``gate_reset``, ``gate_traffic`` and ``gate_stash``, 1.0, 8.9 and 6.0 s
       of processor time)
     - about 7 s
   * - Whole ``make pnr``
     - 399 s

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
       The line of the equivalence step in the output of ``make pnr``
       states whether the assumption was used.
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

A second attempt with the rule on was made on the banked build, on the
synthesized netlist of the run of section 4.2. The check was told that a
register of the netlist may hold the complement of its RTL partner, which the
checker accepts only with the registers paired one to one and the controls
plain. Paired registers in turn rule out the unknown-value assumption of the
table above, so the two findings of the reference had to hold exactly. The
check ran for its whole budget of 3,600 s (2 threads, 578 s of processor time
on the shared machine) and ended without an answer, before it had compared any
point. It was not repeated on the routed netlist. The rule therefore stays
off.

With the rule off, a pulse that the netlist adds on a clock or clear net is
not looked for. The plain form required instead leaves no gate on the clear
nets other than buffers and inverters, and the reduced build has no clock
gates. No two paths of one signal can meet on these nets, so such a pulse
could come only from timing, and recovery and removal of the clear pins are
timed in layout. A netlist in which a clear passes through any other gate is
refused by the check.

The 36 macros (30 RAM macros and 6 register files) are compared at their pins only.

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
   * - ``gate_traffic`` does not compare the directory contents
       (section 4.1).
     - A wrong directory entry in the netlist is found only where it changes
       the snoops, responses or data that the environment checks.
   * - The gate-level tests run on the synthesized netlist, not on the
       routed one.
     - The routed netlist is covered by the equivalence check alone.
   * - Hold at the inputs is checked from a minimum input delay of 32 ps, a sending RVT flop
       whose clock has no insertion delay (section 2.1). Every path from an input and to an
       output meets hold at both corners in the reduced build, the worst from an input by
       18.75 ps at BC (section 4.2).
     - A sender whose clock runs ahead of the slice's clock port by more than the 10 ps hold
       uncertainty plus that slack, or that sends from a faster flop, is not covered. Hold of
       the full configuration is not checked, because only the reduced build is laid out.
   * - The minimum output delay is 0 ps on every output.
     - Hold at the receiving side is not budgeted beyond the clock
       uncertainty.
   * - The hold buffers of the inputs and of the register-file write pins also lie on setup
       paths (section 4.2).
     - The worst setup path at WC (+55.56 ps) passes 11 hold buffers, and the worst path from
       the straps through the slice to ``dat_out_flit`` passes nine. A longer path from an input
       or into a register file, or more hold repair, can take setup below zero.
   * - The full configuration meets the clock by 6 ps by the layout estimate, and its latest
       path runs from ``u_dir.op_d1`` to ``u_dir.u_vic.choice_d3`` (section 3.4).
     - The estimate of a path moves by over 200 ps between netlists of nearly the same RTL, so
       a small change in any unit can take the slack below zero. On commit ``11adde4`` the
       path from ``strap_slice_idx`` to ``req_in_ready`` missed by 22 ps before the slice index
       was registered.
   * - The file lists of ``dv/gate`` name ``build/pnr/gate/netlist.f``.
     - ``make pnr`` with another ``BUILD_DIR`` fails its gate-level step, and
       ``make gate`` must then be run from the default build folder.

7 Victim directory overflow
===========================

The overflow target asks that the back-invalidations for overflow with the
victim directory enabled be at most one fifth of those with it disabled, in
the overflow test of the specification (section 13). ``top_ovf_ratio`` runs
that test, and ``dv/chk/mhn_vic_perf.sv`` is bound to the directory of each
slice to show where victim entries are placed, refilled and lost. The
monitor reports only in the overflow tests. The lines of the test are drawn
from a placement seed (``+placement``, 0 by default), which the simulator
seed does not change, so the same footprint can be measured on several
draws.

7.1 Expected excess
-------------------

With 19,648 lines placed uniformly over 2,048 sets, the number of lines of
one set follows the binomial distribution with n = 19,648 and p = 1/2,048
(mean 9.6). The lines above 16 per set, summed over the sets, come to 76.9
on average (77.0 with the Poisson distribution), in about 39 sets. That
excess is larger than the 64 victim entries, so even with every entry in
use and every freed way refilled, some overflow must go to
back-invalidation at this occupancy. The figures are computed, not
measured.

7.2 Measured occupancy and losses
---------------------------------

The table below gives the monitor's figures for slice 0 with the victim
directory enabled, on the banked directory pipeline. All three runs are
``top_ovf_ratio`` with seed 1 on placement 0, measured with ``make test
TESTS=top_ovf_ratio``, the second and third after adding the plusarg
``+churn=400`` or ``+churn=1000`` to the test's line of
``dv/tests.list``. The means are taken over the fill and the churn, and
the samples every 10,000 cycles show the occupancy during the churn.

.. list-table::
   :header-rows: 1

   * - Figure
     - Churn 100
     - Churn 400
     - Churn 1000
   * - Back-invalidations in the churn, enabled and disabled
     - 35 and 170 (ratio 0.206)
     - 221 and 654 (ratio 0.338)
     - 396 and 1,575 (ratio 0.251)
   * - Valid entries, samples during the churn
     - 54 to 63
     - 51 to 64
     - 44 to 64
   * - Cycles with all 64 entries in use, over the whole run
     - 9.0 %
     - 19.9 %
     - 17.0 %
   * - Ways freed and ways refilled
     - 6,329 and 118
     - 25,244 and 544
     - 63,273 and 1,458
   * - Freed ways not refilled although the set had a victim entry
       (locked in D2, draining or written by the operation ahead)
     - 0
     - 0
     - 0
   * - Misses that filled a free way while an entry of the set stayed
     - 0
     - 0
     - 0
   * - Mean number of valid entries in a set with a free way
     - 0.00
     - 0.00
     - 0.00
   * - Back-invalidations of an entry whose set had a free way
     - 0 of 42
     - 0 of 228
     - 0 of 403

No entry was lost to a missed refill or a lock in any run, and no entry
was back-invalidated while its set had room. Every way freed without a
refill was in a set with no victim entry. The test drives no purge, so the
known case of a purge that empties the refill candidate of its set does
not occur in it.

The same three runs on the single-port directory, before the row array
was banked, gave ratios of 0.269 (46 and 171), 0.344 (224 and 652) and
0.250 (393 and 1,571), with no loss of either kind except one freed way,
in the longest run, whose set's only entry was already draining.

7.3 Placements
--------------

The table below gives the churn of 100 per core on eleven placements of
the lines, with seed 1. Placement 0 is ``top_ovf_ratio`` of the CI list,
and placements 1 to 10 are ``top_ovf_ratio_p1`` to ``top_ovf_ratio_p10`` of
the regression list. All eleven were measured in one ``make regress`` run
limited to these tests. The fill column counts the back-invalidations of
the fill with the directory enabled, and the last column the cycles of that
run with all 64 victim entries of slice 0 in use.

.. list-table::
   :header-rows: 1

   * - Placement
     - Back-invalidations in the churn, enabled and disabled
     - Ratio
     - Back-invalidations in the fill, enabled
     - Cycles with all entries in use
   * - 0
     - 35 and 170
     - 0.206
     - 7
     - 9.0 %
   * - 1
     - 44 and 181
     - 0.243
     - 21
     - 10.3 %
   * - 2
     - 62 and 195
     - 0.318
     - 15
     - 12.8 %
   * - 3
     - 48 and 186
     - 0.258
     - 0
     - 9.0 %
   * - 4
     - 54 and 211
     - 0.256
     - 7
     - 10.0 %
   * - 5
     - 12 and 135
     - 0.089
     - 0
     - 2.5 %
   * - 6
     - 42 and 169
     - 0.249
     - 30
     - 12.3 %
   * - 7
     - 49 and 188
     - 0.261
     - 11
     - 8.8 %
   * - 8
     - 62 and 182
     - 0.341
     - 2
     - 12.2 %
   * - 9
     - 71 and 221
     - 0.321
     - 22
     - 16.6 %
   * - 10
     - 78 and 221
     - 0.353
     - 43
     - 13.0 %

The median ratio is 0.258 (placement 3), the lowest 0.089 (placement 5)
and the highest 0.353 (placement 10). Only placement 5 meets the target.
In every placement the monitor found no freed way left unrefilled while
its set had a victim entry, no miss that filled a free way past an entry
of its set, and no entry back-invalidated while its set had room. The
runs of churn 400 and 1,000 of section 7.2 were made on placement 0 only.
Placement 0 in the coverage build of Verilator, whose random mesh and
memory latencies differ from those of the simulator of the test lists,
gave 0.231 (39 against 169).

7.4 Result
----------

The target is missed, and the loss is in capacity, not in placement of
the entries. The victim directory is full or nearly full through the
churn, and the expected excess of the test's footprint (76.9 lines) is
above its 64 entries. Over eleven placements the ratio runs from 0.089 to
0.353 with a median of 0.258, and one placement meets the target. The
ratio does not settle with the churn length on placement 0 (0.206, 0.338
and 0.251 for churns of 100, 400 and 1,000 per core), and a change of
pipeline timing alone moved its shortest run from 0.269 to 0.206. The
size stays 64, as required, and no further placement rule is in the
RTL.
