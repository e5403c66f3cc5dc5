Layout
======

The engine is laid out in the OpenROAD flow on ASAP7 at the reduced size of 8
sessions, 256 retransmission cells (16 KiB) and 256 templates. At that size
the top has about 290,000 cells, more than one flow run can place and route
on a build machine in a working day, so each unit instantiated by the top is
laid out on its own. ``make pnr`` runs the units one after another, smallest
first, and ``make pnr-report`` collects their results in one table. Both run
outside CI.

Flow
----

Every unit uses the same flow configuration, ``syn/pnr/config.mk``, with the
unit's name and parameters handed in by ``syn/pnr.mk``. The parameters are
the ones ``make synth`` uses. The flow reads the RTL of ``rtl/otoe.f`` through
slang and runs Yosys's generic synthesis without its ABC pass (``-noabc``).
Carry chains become Kogge-Stone prefix trees, as in ``make synth``, and the
platform's full-adder map is left out.

The RAM wrappers are built with ``OTOE_ASAP7`` defined, so that every array
over 4,096 bits becomes a tiling of ``fakeram7_*`` (one port) or
``fakeregfile_*`` (one read, one write) macros and smaller arrays stay in
flops. The macros have no layout of their own, so their GDS may be empty, and
they carry a 2 um placement halo. Their single timing view is used at both
corners.

Timing is checked at two corners, WC (slow, 0.63 V, 100 C) and BC (fast,
0.77 V, 25 C), after detailed routing with parasitics extracted by OpenRCX.

Constraints
-----------

The clock is 390.625 MHz (2.56 ns) on ``clk``. Every other port of a unit has
its own ``-max`` and ``-min`` delay, taken from the synthesis of the unit on
the other side of the wire (``make synth-units``). We run OpenSTA on each
unit's netlist with zero port delays and record, for each port:

* for an output, the latest arrival at the slow corner and the earliest at
  the fast corner, which become the input delays of the units it drives;
* for an input, the time from the port to the capturing register including
  its setup (the period less the worst setup slack), and its hold slack,
  which become the output delays of the units that drive it.

``syn/pnr/io_budget.py`` joins these figures through the port connections of
``otoe_top`` and writes ``syn/pnr/otoe_pnr.sdc`` (``make pnr-sdc``). Where a
port has several peers, the worst figure is taken. The script follows the
continuous assignments of the top, so a net that the top muxes or gates (the
hand-back ``hrel_*`` from the host DMA and the scheduler's ``hb_*``, or the
session release ``srel_*``) takes the worst figure of every unit behind it.
The gates of that glue are not counted, like the wires. A port that is left
open, tied to a constant, or not used by the unit on the other side gets 0 ps.

The engine's own ports get the budget of the Interface specification: inputs
are valid 512 ps after the clock edge and outputs are required 512 ps before
the next edge, with 0 ps for hold. Two paths of the fast path run from engine
port to engine port without a register, the trigger to its answer
(``s_trig_*`` to ``s_trig_accept``, ``s_trig_reason`` and ``s_trig_tag``) and
the abort (``s_decide_*`` and ``s_late_*`` to ``m_axis_tx_tlast`` and
``m_axis_tx_tuser``). They are timed by the fast path's constraints from the
input delay to the output delay, and ``make synth`` reports them for the top
against the same budget (``port_path`` lines of ``timing.txt``). On the RTL
of commit ``7fb68d3`` the two paths take these times of their 1,536 ps
before placement:

.. list-table::
   :header-rows: 1

   * - Path
     - Layout size (``make build/synth/otoe_top/timing.txt``)
     - Full size (``make synth-full``)
   * - Trigger, ``s_trig_template`` to ``s_trig_accept``
     - 1,183 ps (+353 ps)
     - 1,356 ps (+180 ps)
   * - Abort, ``s_late_index`` to ``m_axis_tx_tuser`` or ``m_axis_tx_tlast``
     - 692 ps (+844 ps)
     - 732 ps (+804 ps)

Both ``make pnr-sdc`` and ``make pnr`` fail when a port of a unit's RTL has no
``-max`` and ``-min`` delay pair in the constraints, or when a net of the top
has a driver or a load that the script cannot follow (an ``always`` block, a
module that is not a unit, or a name that is not a net). ``make pnr`` runs
this check (``make pnr-check-sdc``) before any flow run, so constraints that
are older than the RTL stop the layout. The sign-off script of the flow runs
OpenSTA's ``check_setup`` for ports without an input or output delay and for
unconstrained endpoints, and a unit with any of them fails the flow and
``make pnr-report`` (column ``no_delay``).

The header of the constraints file names the commit whose RTL the unit
syntheses behind it were run on.

The neighbours' registers hang on the same clock tree as the unit's own, so
the port delays refer to two virtual clocks whose source latency is the
insertion delay of that tree, measured on a first layout of ``otoe_regs``
after clock tree synthesis: 214 to 260 ps at WC and 139 to 176 ps at BC. Inputs are launched
by ``clk_in`` (260 ps for setup, 139 ps for hold) and outputs are captured by
``clk_out`` (214 ps for setup, 176 ps for hold). On the real clock, every
input is launched at the clock's source and looks late for hold by the whole
insertion delay: ``otoe_regs`` had 2,343 hold violations after clock tree
synthesis and took 4,062 hold buffers that way, against 364 and 649 with the
virtual clocks. SDC gives a check one latency for both corners, so each value
is taken at the corner where the check binds. That is pessimistic for input hold
at WC, and optimistic by up to 84 ps for output setup at BC and output hold at
WC, where the slack is wide.

The sum of the two sides of every connection fits in the period before any
wire between the units is counted. The tightest pair is the fast path's
``rsv_rel_len`` into the retransmission buffer, 1,093 ps of logic in the fast
path after its register and 1,381 ps in the buffer before its register, which
leaves about 90 ps for the wire. The unit runs do not check those wires.

Pass criteria
-------------

A unit passes when every net is routed, the router reports no DRC violation,
and setup and hold slack are non-negative at WC and at BC. A failing path is
fixed in the RTL, never by relaxing the clock.

Results
-------

The figures below come from ``make pnr`` on the RTL of commit ``12af482``
with the flow of commit ``1c82fe5``, three cores a run. Those constraints
were older than the RTL and gave 46 unit ports no delay at all
(``cfg_fw2_ticks`` of ``otoe_regs`` among them), so the paths through those
ports are missing from every slack figure below, and the sign-off had no
check for them. One unit,
``otoe_regs``, has finished, and it failed on hold at the BC corner. A second
run with a hold margin passed (below).

``otoe_regs`` (8 sessions, 256 templates) was the first run. Its figures after
each stage, from the flow's own reports, which give the worse of the two
corners:

.. list-table::
   :header-rows: 1

   * - Stage
     - Figure
   * - Synthesis
     - 20,577 cells, 2,912 um2
   * - Floorplan
     - core of 7,252 um2 at 40% utilisation
   * - Detailed placement
     - setup slack 59 ps with an ideal clock, worst path from ``cnt_fp``
       (arriving 1,410 ps after the fast path's clock) through the event
       counter adders of ``u_cnt``
   * - Clock tree
     - insertion delay 213 to 257 ps at WC and 138 to 174 ps at BC, setup
       slack 258 ps, 649 hold buffers
   * - Global routing
     - 23,108 cells, 43.4% utilisation, setup slack 211 ps, hold slack 0.1 ps,
       no antenna violation
   * - Detailed routing
     - 6,059 violations after the first iteration, none at the end, after 80
       minutes and 7.4 GB
   * - Signoff (``make pnr-report``)
     - 22,003 cells, 3,115 um2 at 43.0%, no DRC violation, no unrouted net,
       setup slack +220 ps at WC and +610 ps at BC, hold slack +43 ps at WC
       and -22 ps at BC, so the unit fails on hold at BC

The flow repairs hold with the slow corner's delays, and routing and the fast
corner took back more than it left, so the BC corner ended 22 ps short. The
whole run took 106 minutes on three cores of a busy machine.

For the second run the flow repairs hold to a 60 ps margin
(``HOLD_SLACK_MARGIN`` in the flow configuration). On the RTL of commit
``031dc0f`` it inserted 2,755 hold buffers after clock tree synthesis and 1,715
after global routing, and ``otoe_regs`` passed: 27,671 cells, 3,536 um2 at
49.0%, no DRC violation, no unrouted net, setup slack +200 ps at WC and +595 ps
at BC, hold slack +105 ps at WC and +31 ps at BC. Detailed routing took 130
minutes at 7.8 GB, and the whole run 174 minutes on three cores of a busy
machine. The hold buffers are about a sixth of the unit's cells, so a smaller
margin may do for the larger units.

``otoe_regs`` was last laid out on the RTL of commit ``7fb68d3`` with the
constraints that ``make pnr-sdc`` wrote from ``make synth`` on that RTL, and it
passed (``make pnr-report``). Against the constraints of the release before,
its section tightened the output delays of ``scfg_valid`` and
``scfg_session`` by 10 ps and of ``cfg_port_mac`` by 30 ps. It has 27,518
cells, 3,511 um2 at 49.1%, no DRC violation, no unrouted net, no port without
a delay, setup slack +186 ps at WC and +623 ps at BC and hold slack +98 ps at
WC and +30 ps at BC. The run took 83 minutes on three cores of a machine
shared with the full-size synthesis and the gate-level build. The timer
wheel's section loosened the output delay of ``ts_now`` by 40 ps, and it was
laid out again on the same constraints and passed: 10,200 cells, 1,350 um2 at
46.0%, no DRC violation, no unrouted net, no port without a delay, setup
slack +826 ps at WC and +1,094 ps at BC and hold slack +92 ps at WC and
+37 ps at BC, in 27 minutes.
On commit ``7f999c8`` the regs unit had 27,488 cells (setup +184 ps and
+622 ps, hold +99 ps and +31 ps, 125 minutes, 79 of them in detailed routing
at 9.6 GB) and the timer wheel 10,216 cells, 1,349 um2 at 46.0% (setup
+775 ps and +1,052 ps, hold +88 ps and +39 ps, 12 minutes, the router at
4.1 GB). Earlier runs on the constraints of
commit ``0bae232`` had passed with similar figures: the regs unit with
27,495 cells (setup +194 ps and +626 ps, hold +97 ps and +31 ps), and the
timer wheel with 10,206 cells (setup +725 ps and +1,003 ps, hold +89 ps and
+37 ps), and before that the regs unit on the constraints of commit
``21b817f`` with 27,258 cells (setup +274 ps and +653 ps, hold +101 ps and
+31 ps) and the timer wheel on those of commit ``ff6fef6`` with 10,198 cells
(setup +668 ps and +942 ps, hold +84 ps and +36 ps).

``otoe_sess_table`` (8 sessions, 20% utilisation) failed in its first run, on
the RTL of commit ``1284da5``, at clock tree synthesis. Hold repair stopped at
the flow's buffer limit after 5,475 hold buffers with 251 ps of hold still
missing at the register behind ``presp_rec`` and about 400 ns of total
negative hold slack. The cause has not been traced, and the unit has not been
run again.

The units after ``otoe_regs`` in ``make pnr`` are, in this order, ``otoe_sess_table`` (20% utilisation
for its 6,537 port bits), ``otoe_timer_wheel``, ``otoe_rx_deliver``,
``otoe_host_dma``, ``otoe_tx_sched``, ``otoe_rtx_buf``, ``otoe_rx_parse``,
``otoe_sess_exec`` and ``otoe_fast_path``.

Gate-level checks
-----------------

``make gate-reset`` (outside CI) simulates the top synthesized by ``make
build/synth/otoe_top/timing.txt`` at the layout size in Icarus Verilog. On
commit 031dc0f that netlist has 301,037 cells, 49,988 flops and 24 RAMs,
which synthesis leaves as black boxes. ``syn/gate/gate_models.py`` turns each
black box back into the RAM wrapper with its behavioural model, at the depth
that its address width gives. The cells are the platform's Verilog models,
whose flops start unknown. The testbench (``dv/gate/otoe_gate_reset_tb.v``)
ties every input to an idle value, holds reset for 4 cycles as the top-level
testbench does, and then samples 18 control outputs before every rising edge
for 2,000 cycles: the stream valid, last and user bits, every ready and valid
of the AXI4-Lite and AXI4 ports, ``m_axi_wlast``, ``s_trig_accept``,
``m_outcome_valid`` and ``irq``. Any unknown sample fails the check.

On that netlist the check passes, with all 18 outputs known on every one of
the 2,000 cycles. The build and run took 7.5 minutes and peaked at 3.1 GB on
a loaded machine. Synthesis took 26 minutes and 4.2 GB. On commit 7f999c8
the netlist has 330,424 cells and 52,836 flops, and the check passes again
with all 18 outputs known on every cycle (2 minutes for the build and run). On commit 7fb68d3 the netlist
has 329,096 cells and 52,841 flops, and the check passes again with all 18
outputs known on every cycle.

``make gate-e2e`` (outside CI) runs ``e2e_basic`` at seed 1 in the top-level
testbench on a netlist of the top. An earlier Verilator build of a flat
netlist of the top passed 6.5 GB and was stopped, so ``make gate-units`` runs
the same synthesis script with each of the ten units kept as its own module,
and Verilator builds each unit as a hierarchical block. This netlist is for
simulation only. Logic is not optimized across unit boundaries, so it has
305,708 cells and 50,610 flops, and its worst path is 2.71 ns (from the
retransmission buffer's room count to the scheduler's token bucket), which
says nothing about the timing of the flat top.

The cells are the platform's Verilog models of the AO, OA, SIMPLE and INVBUF
libraries. Verilator does not take the UDP tables of the platform's flop
models, so the one flop of the netlist (``DFFHQx4``) is modelled as a plain
rising-edge flop in ``syn/gate/otoe_gate_cells.v``. The RAMs are the
behavioural models of ``make gate-reset``. The testbench is built at 8
sessions, 256 cells and 256 templates, without the checker binds, and the
flops start from random values as in the RTL tests. The test passes only
if its own checks, the tshark check of its pcap file and the session-counter
check pass. ``make gate-e2e`` also runs the same test and seed on the RTL at
the same size and compares the two pcap files, which hold every frame of both
ports with its cycle, so any difference in a frame or its timing fails.

On commit 031dc0f, ``e2e_basic`` at seed 1 passes on this netlist, with its
tshark and session-counter checks: the handshake, the 100-byte host message
and its ACK, and the committed trigger's 64-byte segment with the expected
sequence number. The run itself took 3.4 s and 155 MB. The build took about
70 minutes on a machine loaded with other builds: 23 minutes of Verilator
(the launching run peaked at 2.9 GB, each unit's run at 2.0 to 2.2 GB, and
7.3 GB with two units at once) and the rest compiling about 1,550 C++ files
at -O0 (under 0.5 GB a compiler). The same test and seed on the RTL at the
layout size also passes, and its pcap file is byte for byte the netlist's, so
every frame on both ports leaves at the same cycle. Both testbenches were
built with the commands of ``make gate-e2e``, but not in one run of the
target.

On commit 7fb68d3 ``make gate-e2e`` ran from start to end and passed:
``e2e_basic`` at seed 1 passes on the netlist with its tshark and
session-counter checks (4.7 s of run time), the RTL run at the same size and
seed passes, and the two pcap files are equal. The netlist's testbench took
28 minutes to build on a machine shared with a layout and the full-size
synthesis.
