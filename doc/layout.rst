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

Hold is repaired to a 60 ps margin (``HOLD_SLACK_MARGIN``) after clock tree
synthesis and after global routing. Five units take settings of their own,
which ``syn/pnr.mk`` hands to the flow (``PNR_ARGS_<unit>``):

* The session table, the execute stage, the scheduler, the retransmission
  buffer and the fast path repair hold with ``syn/pnr/hold_repair.tcl``. It
  wraps the flow's ``repair_timing`` so that the call may use the platform's
  delay cells ``HB1xp67`` to ``HB4xp67`` (the platform's dont-use list hides
  them with every other ``xp`` cell) and may insert hold buffers up to 50% of
  the instances (``PNR_HOLD_BUFFER_PERCENT``), where the flow stops with an
  error at 20%. The cells are dont-use again when the call returns. Margins,
  constraints and corners stay those of the flow. These units have dies of
  120 to 230 um, whose clock trees reach 370 to 660 ps at WC, while an input
  is launched at 139 ps (Constraints), so thousands of port bits that feed a
  register through a few gates need 100 to 400 ps of delay each: the session
  table took 9,492 hold buffers, where the flow's 20% allowance had stopped
  it 245 ps short, and the execute stage and the scheduler had stopped there
  as well.
* The session table's 6,541 pins are placed on M4 and M6 (horizontal edges)
  and M5 and M7 (vertical edges), and the unit takes 30% utilisation. On M4
  and M5 alone they needed a 170 um die at 20%, whose clock tree reached
  527 ps at WC; on M4 to M7 they fit the 123 um die of 40%, whose clock tree
  reached 374 ps, but global routing overflowed at the pin edges (Results).
* The retransmission buffer's 27 macros have a 5 um halo. With 2 um the macro
  placer left a 1.1 um channel that the power grid could not fill
  (``PDN-0179``).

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
of commit ``a0580be`` the two paths take these times of their 1,536 ps
before placement:

.. list-table::
   :header-rows: 1

   * - Path
     - Layout size (``make build/synth/otoe_top/timing.txt``)
     - Full size (``make synth-full``)
   * - Trigger, ``s_trig_session`` to ``s_trig_accept``
     - 1,347 ps (+189 ps)
     - 1,391 ps (+145 ps)
   * - Abort, ``s_late_index`` to ``m_axis_tx_tuser``
     - 731 ps (+805 ps)
     - 692 ps (+844 ps)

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

For a connection from a register in one unit to a register in the next, the
sum of the two sides fits in the period before any wire between the units is
counted. The tightest such pair is the fast path's ``rsv_rel_len`` into the
retransmission buffer, 1,093 ps of logic in the fast path after its register
and 1,381 ps in the buffer before its register, which leaves about 90 ps for
the wire. The unit runs do not check those wires.

A path that crosses a unit from an input port to an output port without a
register is in neither side's figure: the unit is given the input's arrival
and the output's required time, and its own logic between them must fit in
what is left. Each unit's synthesis maps such logic without the port delays,
as if it had the whole period, so it may come out slower than that. Two
such paths were found by the layouts. The scheduler's index hint
(``rtq_end`` to ``lk_valid`` and ``lk_seq``) missed by 580 ps after clock
tree synthesis while the execute stage added up the request's end behind its
E2 registers. The execute stage registers that end in E1, and the
constraints give ``rtq_end`` 500 ps instead of 1,450 ps. The fast
path's trigger decision feeds the scheduler's token bucket
(``s_trig_template`` and ``s_trig_session`` to ``tb_take_session``) and its
late fields feed the reservation release and the sequence advance
(``s_late_*`` to ``rsv_rel_len``, ``nsq_adv_len`` and ``nsq_adv_valid``);
these miss (Results) and are listed in the known issues.

Pass criteria
-------------

A unit passes when every net is routed, the router reports no DRC violation,
no port or endpoint is left without a delay, and setup and hold slack are
non-negative at WC and at BC. ``make pnr`` checks this for each unit once its
flow has ended: the unit's row of ``syn/pnr/report.tcl`` (the table of
``make pnr-report``) must read ``pass``, or the unit fails and so does the
target. The row is kept in ``build/pnr/<unit>/signoff.txt``. A failing path
is fixed in the RTL, never by relaxing the clock.

Results
-------

The two units that pass were laid out on the RTL of commit ``a0580be`` with
the constraints of commit ``193cb0b`` (written from the syntheses of that
RTL), each by ``make pnr PNR_UNITS=<unit> PNR_CORES=6``, one after the other
on a machine of 8 cores and 24 GB. The other figures come from flow runs on
commit ``751e6bc`` (RTL of commit ``c144082`` and the constraints written
from it), except where a row names another commit, two cores a run, with up
to seven runs at once. Their RTL and constraints have changed since (the
execute stage's receive and SACK slices, and every unit's section of the
constraints by up to 160 ps), and they were not run again. Stages are the
flow's own reports, which give the worse of the two corners; the sign-off row
comes from ``make pnr-report``. ``make pnr`` itself, all units one after the
other, has not been run from start to end on this release.

.. list-table::
   :header-rows: 1

   * - Unit
     - Furthest stage
     - Figures
   * - ``otoe_regs``
     - sign-off, pass
     - 27,594 cells, 3,516 um2 at 49.1%, no DRC violation, no unrouted net,
       no port without a delay, setup slack +202 ps at WC and +631 ps at
       BC, hold slack +96 ps at WC and +33 ps at BC (41 minutes, 9.2 GB at
       the detailed router)
   * - ``otoe_timer_wheel``
     - sign-off, pass
     - 10,189 cells, 1,349 um2 at 46.0%, no DRC violation, no unrouted net,
       no port without a delay, setup slack +792 ps at WC and +1,054 ps at
       BC, hold slack +86 ps at WC and +35 ps at BC (14 minutes, 4.6 GB)
   * - ``otoe_sess_exec``
     - detailed routing, stopped
     - hold repair after clock tree synthesis met the 60 ps margin, setup
       slack +4 ps after global routing with no overflow; the detailed router
       was stopped by the kernel's out-of-memory killer at 15 to 16 GB in its
       first iteration, beside other runs
   * - ``otoe_tx_sched``
     - detailed routing, stopped
     - setup slack +2 ps after clock tree synthesis (the index hint path that
       missed by 580 ps on the constraints of commit ``7fb68d3``), +0.04 ps
       after global routing with no overflow; 20,730 violations after the
       router's first iteration, and the router was stopped at 24 GB, the
       machine's memory
   * - ``otoe_rtx_buf``
     - detailed routing, stopped
     - the power grid passes with the 5 um halo; hold met after clock tree
       synthesis (3,658 hold buffers), setup slack +2 ps after global routing
       with no overflow; the detailed router was stopped by the out-of-memory
       killer in its first iteration
   * - ``otoe_sess_table``
     - global routing, failed at 40%
     - at 40% utilisation with pins on M4 to M7 (123 um die), hold repair
       after clock tree synthesis met the margin with 9,492 hold buffers, and
       global routing ended with 1,950 overflowing edges, 1,088 of them on M6
       and 432 on M4, the pin layers of the horizontal edges (``GRT-0116``).
       ``syn/pnr.mk`` now gives the unit 30% (about 142 um), which has not
       been laid out to the end
   * - ``otoe_rx_parse``
     - detailed routing, stopped
     - run on commit ``654bab2``, whose RTL, flow settings and constraints
       for this unit are those of this release: setup slack +359 ps after
       global routing; 10,590
       violations after the router's first iteration, then stopped by the
       out-of-memory killer at about 13 GB
   * - ``otoe_fast_path``
     - clock tree synthesis (older run)
     - not laid out on this commit. An earlier run on commit ``654bab2``
       (the same RTL and the same constraints for this unit, without the hold
       settings) had setup slack -610 ps after clock tree synthesis and
       -582 ps at iteration 762 of the setup repair that follows (67
       endpoints), on the trigger's path to ``tb_take_session`` and the late
       fields' paths to ``rsv_rel_len`` and ``nsq_adv_*`` (Constraints); that
       run was stopped there by hand, before hold repair; this miss is in the
       known issues
   * - ``otoe_rx_deliver``, ``otoe_host_dma``
     - not laid out
     - no flow run on the RTL of commit ``c144082`` or later

The detailed router of the larger units needs 13 to 24 GB a run on two
threads, so on a machine of 24 GB only one of them can route at a time, and
``make pnr`` runs them one after another. The units stopped in detailed
routing have no sign-off figure.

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
has 329,096 cells and 52,841 flops, and on commit a0580be 333,038 cells and
52,924 flops, and the check passes on both with all 18 outputs known on every
cycle.

``make gate-e2e`` (outside CI) runs ``e2e_basic`` at seed 1 in the top-level
testbench on a netlist of the top. An earlier Verilator build of a flat
netlist of the top passed 6.5 GB and was stopped, so ``make gate-units`` runs
the same synthesis script with each of the ten units kept as its own module,
and Verilator builds each unit as a hierarchical block. This netlist is for
simulation only. Logic is not optimized across unit boundaries, so it has
337,457 cells and 53,527 flops on commit a0580be, and its worst path is 2.70 ns (from the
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

On commit a0580be ``make gate-e2e`` ran from start to end and passed:
``e2e_basic`` at seed 1 passes on the netlist with its tshark and
session-counter checks (6.5 s of run time), the RTL run at the same size and
seed passes, and the two pcap files are equal. The synthesis with the units
kept took 14 minutes and the netlist's testbench 23 minutes to build, on a
machine shared with the full-size synthesis.
