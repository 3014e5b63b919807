Timing
======

The switch runs on one core clock of 12.5 ns (80 MHz), and every unit must
meet it at the slow corner of IHP SG13G2 (1.08 V, 125 °C) with the SRAM
macros that the RAM wrappers choose. Synthesis gives an estimate of each
unit and of the whole switch, and the layout flow gives the setup and hold
slack of each routed unit at the slow and fast corners. The whole switch is
too large to lay out in one piece, so it is laid out unit by unit.

Every figure on this page names the make target that measured it and the
commit it was measured on. Where the run did not record its commit, the
commit given is the one that recorded the figure. The column RTL since
compares the unit's own files, and the files of every module it
instantiates, with this release (``git diff -w``). Same means that none
of them has changed since that commit, and changed means that the figure
describes earlier RTL of the unit. The packages have changed since most of
these commits. Since commit ``c295473`` they differ only by a fourth value
of the two-bit FRER role of a copy (``FrerDiscarded``), and whether that or
the earlier package changes reach each unit was not analysed.

Unit constraints
----------------

Each unit is synthesized on its own against ``syn/unit.sdc``. Its ports are
taken to meet flops of the neighbouring units, so every input and every
output is given 2.5 ns of the cycle for the neighbour's clock-to-output and
the wires between them.

=======================  =============================================
Setting                  Value
=======================  =============================================
Clock period             12.5 ns, or ``CLOCK_PERIOD`` where it is set
Clock uncertainty        0.25 ns
Input delay              2.5 ns maximum, 0.5 ns minimum, every input
Output delay             2.5 ns maximum, 0.5 ns minimum, every output
Output load              0.01 pF
=======================  =============================================

A path that enters a unit and leaves it again without a flop therefore has
7.25 ns inside the unit. Such paths (``hdr`` to ``hdr_ready`` in the header
pipeline, ``enq_valid`` to ``enq_ready`` in the queue manager) chain across
units at the top, where only the whole design can time them. The APB side
of ``gft_apb_bridge`` runs on ``pclk``, which the unit constraints do not
create, so only its core-clock half is timed by a unit run.

To measure a unit, run from the repository root::

    make synth-one SYNTH_TOP=<module> CFG=<build>

Synthesis reads the design file list ``rtl/gft.f``, all SRAM macro libraries
at the slow corner and the unit constraints, and prints the estimated slack
and the latest path at the end of its run. The netlist is written to
``build/syn/<module>.v``. Set ``SYNTH_SDC`` to time the unit against
another copy of the constraints.

A unit must also meet 10.0 ns on its own, which leaves about 2.5 ns of the
cycle for the wires of the whole netlist. To measure that margin, give the
period on the command line::

    make synth-one SYNTH_TOP=<module> CFG=<build> CLOCK_PERIOD=10.0

The input and output delays stay at 2.5 ns, so a path from an input to an
output has 4.75 ns inside the unit at that period.

Unit results
------------

The table gives the estimated slack in ns at the slow corner from ``make
synth-one SYNTH_TOP=<unit> CFG=<build>``, with the build named in the column
heading. A negative figure is a missed clock. Synthesis spends any time
left on a path to save area, so a unit that meets the clock usually shows a
slack of a few tens of picoseconds. The same runs also estimate the slack
of a build for speed, which was 2.6 ns or more for every unit except
``gft_frer`` (large build), ``gft_frer_update`` (default and large builds)
and ``gft_gcl_tracker``, for which the runs give no such figure.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 22 17

   * - Unit
     - ``CFG=GftCfgDefault``
     - ``CFG=GftCfgSmall``
     - ``CFG=GftCfgLarge``
     - Commit
     - RTL since
   * - ``gft_mac_rx``
     - 0.008
     - 0.008
     - 0.008
     - ``d2acd71``
     - changed
   * - ``gft_crc32``
     - 0.01
     - 0.01
     - 0.01
     - ``d2acd71``
     - same
   * - ``gft_mms_rx``
     - 0.15
     - 0.15
     - 0.15
     - ``d2acd71``
     - changed
   * - ``gft_parser``
     - 0.49
     - 0.49
     - 0.49
     - ``d2acd71``
     - changed
   * - ``gft_cpu_port``
     - 1.40
     - 1.40
     - 1.40
     - ``d2acd71``
     - changed
   * - ``gft_hdr_arb``
     - 0.01
     - 0.10
     - 0.03
     - ``d2acd71``
     - changed
   * - ``gft_fdb``
     - 0.12
     - 0.12
     - 0.12
     - ``d2acd71``
     - changed
   * - ``gft_vlan_table``
     - 2.75
     - 2.75
     - 2.74
     - ``d2acd71``
     - changed
   * - ``gft_classifier``
     - 0.22
     - 0.06
     - 0.52
     - ``d2acd71``
     - changed
   * - ``gft_fwd_pipe``
     - 0.03
     - 0.20
     - 0.11
     - ``d2acd71``
     - changed
   * - ``gft_psfp``
     - 5.55
     - 1.66
     - 6.60
     - ``d2acd71``
     - changed
   * - ``gft_frer``
     - 0.01
     - 0.08
     - 0.14
     - ``e73d2bc``, large ``95a6fb7``
     - changed
   * - ``gft_frer_update``
     - 0.05
     - 0.02
     - 0.03
     - ``d2acd71``
     - changed
   * - ``gft_buf_arb``
     - 5.93
     - 5.93
     - 5.93
     - ``d2acd71``
     - same
   * - ``gft_ing_writer``
     - 0.13
     - 1.62
     - 1.88
     - ``0fa6d6b``
     - changed
   * - ``gft_cell_mgr``
     - 0.03
     - 0.08
     - 0.06
     - ``d2acd71``
     - changed
   * - ``gft_queue_mgr``
     - 0.23
     - 0.06
     - 0.21
     - ``d2acd71``
     - changed
   * - ``gft_pkt_mem``
     - 1.68
     - 2.68
     - 0.03
     - ``d2acd71``
     - changed
   * - ``gft_egr_reader``
     - 3.80
     - 3.04
     - 1.40
     - ``d2acd71``
     - changed
   * - ``gft_egr_sched``
     - 0.06
     - 0.007
     - 0.008
     - ``8fb4d20``, small and large ``d2acd71``
     - changed
   * - ``gft_frame_editor``
     - 0.44
     - 0.44
     - 0.44
     - ``d2acd71``
     - changed
   * - ``gft_tx_fcs``
     - 0.10
     - 0.10
     - 0.10
     - ``d2acd71``
     - changed
   * - ``gft_mms_tx``
     - 0.21
     - 0.21
     - 0.21
     - ``20c4949``
     - changed
   * - ``gft_mac_tx``
     - 0.06
     - 0.06
     - 0.06
     - ``d2acd71``
     - changed
   * - ``gft_timebase``
     - 0.02
     - 0.02
     - 0.02
     - ``e73d2bc``
     - changed
   * - ``gft_ts_fifo``
     - 5.73
     - 5.73
     - 5.73
     - ``d2acd71``
     - changed
   * - ``gft_seq_divider``
     - 4.27
     - 4.27
     - 4.27
     - ``e73d2bc``
     - same
   * - ``gft_gcl_scan``
     - 0.04
     - 0.05
     - 0.05
     - ``60f24a5``, small and large ``ff2a05e``
     - same, small and large changed
   * - ``gft_gcl_tracker``
     - 0.08
     - 0.002
     - 0.002
     - ``60f24a5``, small and large ``ff2a05e``
     - same, small and large changed
   * - ``gft_gcl_guard``
     - 0.07
     - 0.12
     - 0.12
     - ``60f24a5``, small and large ``ff2a05e``
     - same, small and large changed
   * - ``gft_gcl_step``
     - 0.03
     - Not run
     - Not run
     - ``60f24a5``
     - same
   * - ``gft_gate_engine``
     - 0.16
     - 0.06
     - 0.04
     - ``60f24a5``
     - changed
   * - ``gft_gcl_commit``
     - 0.11
     - 0.16
     - 0.16
     - ``e73d2bc``
     - changed
   * - ``gft_apb_bridge``
     - 6.42
     - 6.42
     - 6.42
     - ``d2acd71``
     - changed
   * - ``gft_irq_ctrl``
     - 7.96
     - 7.96
     - 7.96
     - ``d2acd71``
     - same
   * - ``gft_regs_port``
     - 0.46
     - 0.42
     - 0.05
     - ``d2acd71``
     - changed
   * - ``gft_regs_gcl``
     - 0.01
     - 0.09
     - 0.14
     - ``d2acd71``
     - changed
   * - ``gft_regs``
     - 0.01
     - 0.07
     - 0.08
     - ``d2acd71``
     - changed
   * - ``gft_rmon_tap``
     - 6.16
     - 6.16
     - 6.16
     - ``d2acd71``
     - changed
   * - ``gft_rmon``
     - 0.47
     - 0.08
     - 0.57
     - ``d2acd71``
     - changed
   * - ``gft_ct_delay``
     - 6.52
     - Not run
     - Not recorded
     - ``53292dc``
     - same

``gft_tbl_port``, ``gft_ing_order``, ``gft_cell_refs``, ``gft_egr_proj``,
``gft_egr_shaper``, ``gft_egr_share``, ``gft_mms_frag``,
``gft_frer_records``, ``gft_psfp_meter``, ``gft_regs_table``,
``gft_ct_permit``, ``gft_ct_egress`` and ``gft_ct_frer`` have no row of
their own. They were synthesized inside the units that hold them, and on
their own at the small build by ``make pnr`` (Place and route).

Because a run at 12.5 ns spends the spare time on area, the real margin of
FRER on the large build was measured against copies of ``syn/unit.sdc``
with a shorter clock period::

    make synth-one SYNTH_TOP=gft_frer CFG=GftCfgLarge SYNTH_SDC=<that copy>

On commit ``edd8de6`` the unit met 10.5 ns with 0.03 ns to spare (105,841
cells), on a path from the row bypass select through the window update into
the row register of the write stage. At 9.5 ns synthesis found the clock out
of reach (-2.83 ns) and gave up on the rest of the netlist, so that figure
only shows that the unit needs more than 9.5 ns. The RTL of ``gft_frer``
has changed since that commit.

Unit results at 10.0 ns
~~~~~~~~~~~~~~~~~~~~~~~

Every unit should meet 10.0 ns on its own, so that about 2.5 ns of the
cycle is left for the wires of the whole netlist. The table gives the 10 ns
column for the units most likely to miss, from ``make synth-one
SYNTH_TOP=<unit> CFG=<build> CLOCK_PERIOD=10.0``, with the slack in ns and
the cells and registers of one copy on the default build. The other units
were not run at 10.0 ns.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 22 15 15

   * - Unit
     - ``CFG=GftCfgDefault``
     - ``CFG=GftCfgLarge``
     - Cells (registers), default
     - Commit
     - RTL since
   * - ``gft_egr_sched``
     - 0.07
     - 0.10
     - 28,916 (2,196)
     - ``5bebdb5``
     - changed
   * - ``gft_egr_sched``
     - 0.06
     - Not run
     - Not recorded
     - ``718522a``
     - changed
   * - ``gft_egr_proj``
     - 0.09
     - 0.09
     - 9,885 (788)
     - ``5bebdb5``
     - changed
   * - ``gft_egr_shaper``
     - 0.12
     - 0.16
     - 5,252 (592)
     - ``5bebdb5``
     - same
   * - ``gft_gate_engine``
     - 0.05
     - 0.04
     - 25,977 (2,700)
     - ``5bebdb5``
     - changed
   * - ``gft_gate_engine``
     - -0.18
     - -0.04
     - 26,439 (2,700)
     - ``d70363e``
     - changed
   * - ``gft_gate_engine``
     - -0.20
     - -0.03
     - 26,911 (2,711)
     - ``3363818``
     - same
   * - ``gft_gcl_guard``
     - 0.008
     - 0.008
     - 10,358 (1,024)
     - ``5bebdb5``
     - same
   * - ``gft_gcl_scan``
     - 0.04
     - 0.04
     - 2,034 (342)
     - ``5bebdb5``
     - same
   * - ``gft_gcl_commit``
     - 0.06
     - 0.09
     - 6,067 (739)
     - ``5bebdb5``
     - same
   * - ``gft_gcl_step``
     - 0.03
     - 0.03
     - 4,574 (566)
     - ``5bebdb5``
     - same
   * - ``gft_gcl_tracker``
     - 0.009
     - 0.009
     - 4,031 (343)
     - ``5bebdb5``
     - same
   * - ``gft_mms_tx``
     - 0.07
     - 0.07
     - 6,063 (814)
     - ``5bebdb5``
     - changed
   * - ``gft_mms_frag``
     - 0.009
     - 0.009
     - 1,053 (226)
     - ``5bebdb5``
     - changed
   * - ``gft_frer_update``
     - -1.50
     - -2.10
     - 5,952 (0)
     - ``5bebdb5``
     - changed
   * - ``gft_psfp_meter``
     - 0.07
     - -0.41
     - 12,638 (1,529)
     - ``5bebdb5``
     - same
   * - ``gft_timebase``
     - 0.003
     - 0.003
     - 6,407 (848)
     - ``5bebdb5``
     - changed
   * - ``gft_timebase``
     - 0.08
     - Not run
     - 6,507 (945)
     - ``d70363e``
     - changed

Commit ``5bebdb5`` has the RTL from before the registered time
distribution, and commit ``d70363e`` that with it. The time base's state
now runs a cycle ahead, and its 97 added registers hold the time that the
units see, ``pps`` and the slew left.

Three units miss. The gate engine misses on the path from ``now`` to
``step_ready``, which enters and leaves it without a register and so has
4.75 ns inside the unit at this period. On it the stepped time, a sum of
the time and the step, is compared with the shadow's next change. In the
switch ``now`` comes from the slice's time register beside the engine and
``step_ready`` goes to a register at the top, and at 12.5 ns the path has
7.25 ns. Registering the compare would add a cycle to the window in which
the shadow must not change, and the two engines of the step test of the
gate engine then no longer step together (TDS-01 of the design review), so
the path was left as it is.

``gft_frer_update``, FRER's recovery update, has no register in these runs
and misses on a path that enters and leaves it (``row_in`` to ``row_out``
on the default build, ``op`` to ``row_out`` on the large build), so it has
4.75 ns inside the unit. ``gft_frer``, which holds it, was not run at
10.0 ns. ``gft_psfp_meter`` misses on the large build on the combinational
path from ``charge_valid`` to ``charge_ready``, which also enters and
leaves the unit without a register. Neither of these two was pipelined for
it.

Whole switch
------------

The whole switch is synthesized in one piece at full size against
``syn/gft.sdc``, which gives the port words 5 ns of the cycle on each side.
To measure it, run from the repository root::

    make synth CFG=<build>

The target prints the cells, the estimated slack and the latest path, keeps
the log, the cell statistics and the netlist in ``build/syn``, and fails
when the clock is missed. ``make synth-paths CFG=<build>`` runs the same
synthesis and also writes the estimate behind the slack
(``gft_switch.<build>.estimate.txt``), the 200 latest endpoints
(``.ends.txt``) and the latest path in full (``.path.txt``).

Synthesis buffers every net that drives 16 or more register data pins
itself (``pin_trees 16`` in ``tools/flow.mk``), so that the estimate times
the buffer trees of the time registers and the resets as built rather than
leaving them to the layout.

.. list-table::
   :header-rows: 1
   :widths: 28 18 10 44

   * - Command
     - Cells (registers)
     - Slack (ns)
     - Latest path
   * - ``make synth CFG=GftCfgDefault SYNTH_THREADS=3``
     - 2,445,401 (352,571)
     - 0.03
     - ``rst_n`` to ``s_tready``, from a port to a port
   * - ``make synth CFG=GftCfgLarge SYNTH_THREADS=3``
     - 2,680,166 (448,564)
     - -2.80
     - State of the time base (bit 0) to the projected free time (bit 31)
       in the scheduler of port 0

The default build meets the clock on commit ``d07e81b``, and ``make synth``
passes. The slack is the lower of the estimate and of a timing of the
netlist without wires, which here gives the path from the core reset to
the ready output of the CPU port's injection stream. The latest path
between registers runs from a slice's time register to the end time that
its scheduler works out for a pick (``u_sched.pre_end``), with 0.10 ns to
spare in ``make synth-paths`` on commit ``d7fd225``, whose RTL differs
only in FRER's issue stage. The run took about 9 minutes with
``SYNTH_THREADS=3`` on a shared machine, and the same synthesis of an
earlier commit took at most 8.8 GB of memory.

On commit ``a8064ed`` the default build missed by 15.51 ns with 2,442,448
cells. Synthesis found the clock out of reach there, and then aims only at
what is in reach, so every other path was built for area and missed as
well. Four paths were mended in the RTL:

* FRER picked the record whose cut-through wait ran out by a chain of
  priority over every record, and read the record of the message beside
  the lanes by its index among every record. A tree now picks the record,
  and the select of the message's record is decoded a stage ahead.
* The ingress writer gathered the copies that later frames must not
  overtake by a select by class for every decision entry. In the flat
  netlist this became a chain of about 150 cells. Each class is now one OR
  of its entries.
* The gate engine's step ready, which goes to the time base in the same
  cycle, compared the stepped time with an event that was itself chosen
  by a compare. Both candidate compares now run at once, and the result is
  chosen after.
* FRER's issue stage read the stream and number of a granted message from
  the record among every record, which the FRER layout missed on (Place and
  route). They now come from the context's ring.

With the first two mended, the default build missed by 0.59 ns on commit
``9e16db5`` (``make synth-paths``), on the gate engine's path. The large
build was not synthesized on this release's RTL, so its figure is that of
commit ``9293e18``, before the registered time distribution and FRER's
records, and is a listed miss (Known issues).

Synthesis builds and sizes every unit against an estimate of its own
wires. In the default runs of ``make synth-paths`` on commits ``378cd65``
and ``7c2b88f`` that estimate met the clock in every module, with 0.004 ns
to 0.39 ns to spare at the top. The slack that ``make synth`` prints comes
from a second timing of the whole flat netlist, with wires drawn from its
whole area and less repair. A deep path that met its own estimate with
little to spare, because synthesis spent the rest on area, therefore misses
by 2 ns or more whatever unit it lies in, and a carry that crosses 33 bits
or more in one cycle, which synthesis rebuilds at the least area as a
ripple, can miss by 2 to 4 ns. The path that comes out last moves between
units with small changes elsewhere. The unit runs, in which every unit
meets the clock, and the unit layouts are the closer figures.

Cells by unit
~~~~~~~~~~~~~

To see where the cells of the whole switch lie, run::

    make synth-units CFG=<build>

The target runs the synthesis of ``make synth`` with every module kept as
its own cell group after a flat optimization, and sums the cell statistics
of each unit below the top with everything inside it. Its totals lie close
to those of ``make synth`` but are not the same netlist, and it judges the
clock by the modules' estimates, so its slack is not the figure of the
whole switch.

The default build was measured on commit ``a4f0ede``, which gave 1,257,688
cells and 183,914 registers with 109 SRAM macros. That commit predates the
ingress writer's queues of closing ends and of decisions in frame order,
which added about 90,000 cells to the default build (``make synth`` gave
1,253,225 cells on commit ``28be5ba`` and 1,343,613 on commit
``9293e18``). The large build was measured with ``make synth-units
CFG=GftCfgLarge SYNTH_THREADS=6`` on commit ``9293e18``, which gave
2,679,770 cells and 448,009 registers with 160 SRAM macros. Copies counts
the instances below the top, Macros the SRAM macros inside them, and each
macro counts as one cell. The top level of the default build includes the
logic of the port slices outside their units, which the large build gives
on a row of its own.

=============================  =======  ===================  =======  =======  ===================  =======
Unit                           Default  Default              Default  Large    Large                Large
                               copies   cells (registers)    macros   copies   cells (registers)    macros
=============================  =======  ===================  =======  =======  ===================  =======
``gft_gate_engine``            9        221,163 (27,164)     9        17       317,407 (42,474)     17
``gft_egr_sched``              9        189,835 (14,469)     0        17       311,162 (25,692)     0
``gft_ing_writer``             15       102,635 (27,859)     0        31       601,449 (151,476)    0
Top level, outside the units   1        69,707 (78)          0        1        128,903 (113)        0
Port slice, outside its units  -        -                    -        16       9,342 (0)            0
``gft_frame_editor``           15       67,866 (11,209)      0        31       161,718 (22,839)     0
``gft_egr_reader``             15       67,604 (17,487)      0        31       223,835 (60,881)     0
``gft_fwd_pipe``               1        66,198 (9,308)       17       1        84,689 (10,796)      17
``gft_frer``                   1        66,137 (7,208)       22       1        103,395 (12,023)     23
``gft_cell_mgr``               1        55,711 (4,735)       8        1        73,737 (5,819)       8
``gft_regs``                   1        50,850 (9,642)       0        1        78,762 (14,280)      0
``gft_rmon``                   1        49,801 (7,164)       2        1        96,227 (13,489)      4
``gft_parser``                 15       44,359 (10,021)      0        31       90,671 (20,942)      0
``gft_queue_mgr``              1        27,457 (5,645)       18       1        29,220 (5,513)       34
``gft_mms_tx``                 6        25,608 (2,487)       0        14       58,571 (5,827)       0
``gft_ts_fifo``                16       22,689 (6,400)       0        32       46,094 (12,800)      0
``gft_ct_egress``              8        19,335 (4,176)       0        16       41,924 (8,368)       0
``gft_mac_rx``                 8        18,818 (3,338)       0        16       35,436 (6,730)       0
``gft_mms_rx``                 6        16,995 (3,630)       0        14       39,720 (8,428)       0
``gft_mac_tx``                 8        14,680 (3,300)       0        16       27,677 (6,452)       0
``gft_psfp``                   1        13,655 (2,026)       9        1        13,888 (2,022)       9
``gft_pkt_mem``                1        12,747 (270)         8        1        46,586 (530)         16
``gft_rmon_tap``               30       10,036 (2,203)       0        62       21,184 (4,641)       0
``gft_timebase``               1        7,395 (848)          0        1        7,549 (848)          0
``gft_gcl_commit``             1        5,383 (739)          0        1        5,208 (748)          0
``gft_ct_frer``                1        3,603 (297)          0        1        13,085 (571)         0
``gft_ct_delay``               8        3,126 (1,057)        16       16       6,266 (2,104)        32
``gft_cpu_port``               1        2,197 (603)          0        1        2,332 (643)          0
``gft_egr_share``              6        782 (216)            0        14       1,797 (481)          0
``gft_fifo``                   8        705 (144)            0        16       1,324 (288)          0
``gft_apb_bridge``             1        611 (191)            0        1        612 (191)            0
All                            195      1,257,688 (183,914)  109      -        2,679,770 (448,009)  160
=============================  =======  ===================  =======  =======  ===================  =======

The table predates the registered time distribution of commit
``d70363e``, which added 6,859 register bits to the default build and
12,243 to the large build, 3,283 and 5,091 without the port configuration
registers that were taken out again (Time distribution). ``make synth-units`` was not
run on it. ``make synth`` of the default build gave 1,352,412 cells and
207,865 registers on it (Whole switch), but other units changed between
that run and the one before it.

The nine gate engines of the default build (one per port and the stream
gate engine) are the largest part. Most of an engine is logic around
32-bit times, with about 3,000 registers. The ingress writers lead the
large build, because their queues of closing ends and of decisions grow
with the port count, and these queues were not moved into RAM. The largest
flop stores left are buffers of a few entries that every context or port
keeps for itself: three 256-bit beats in each ingress writer and each
egress reader, the frame editors' eight-word data and four-entry decision
FIFOs, the parsers' two-entry header FIFO, and the flop arrays of the gate
list and port registers. Each is far shallower than the smallest macro of
64 rows, which would take more area than its flops.

``make synth-one`` gives the cells of a single copy of a unit. The table
gives those that the runs recorded.

===================================  ====================  ============
Unit and build                       Cells (registers)     Commit
===================================  ====================  ============
``gft_gate_engine``, default         25,105 (2,700)        ``60f24a5``
``gft_gate_engine``, small           28,097 (3,409)        ``60f24a5``
``gft_gate_engine``, large           25,121 (2,702)        ``60f24a5``
``gft_egr_sched``, default           27,174 (2,196)        ``8fb4d20``
``gft_mms_tx``                       5,691 (813)           ``20c4949``
``gft_ing_writer``, default          13,314                ``0fa6d6b``
``gft_ing_writer``, small            11,602                ``0fa6d6b``
``gft_ing_writer``, large            16,889                ``0fa6d6b``
``gft_ct_delay``, default            404 (146)             ``53292dc``
===================================  ====================  ============

A gate engine is measured with 8 gates and on the default build with its
256-entry list in a macro, which is not counted, while the small build
holds its 8-entry list in flops. The stream gate engine, with 16 gates, was
not measured on its own. Two runs of nearly the same RTL differed by about
400 cells, because synthesis trades spare time for area. The cut-through
delay line holds two 64 x 32 two-port SRAM macros, each counted as one
cell, and its area of 114,727 um² includes them. Of those units only
``gft_gate_engine`` and ``gft_ct_delay`` have the RTL of this release.

Timing exceptions
-----------------

``syn/gft.sdc`` holds the exceptions below, and the unit constraints hold
none. Both resets have a maximum and a minimum input delay against their
own clock, like the other ports of that clock (5.0 and 0.5 ns against
``clk``, 8.0 and 0.5 ns against ``pclk``), so the release of each is timed
for recovery by synthesis and for recovery and removal by the layout. You
must therefore release each reset from a flop of its own clock.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_max_delay 12.5 -ignore_clock_latency`` from ``clk`` to
       ``pclk`` and from ``pclk`` to ``clk``
     - The clocks are unrelated. Every path between them ends in the APB
       bridge, at a synchronizer or at a request or response register
       that is read two synchronizer stages after its toggle, so data that
       arrives within one core clock period has settled when it is read.
   * - ``set_false_path -hold`` between ``clk`` and ``pclk``
     - The edges of unrelated clocks have no fixed distance, so there is
       no hold requirement between them.
   * - ``set_false_path`` from ``rst_n`` to ``pclk`` and from ``presetn``
       to ``clk``
     - Each reset enters the other clock only at a reset synchronizer of
       the APB bridge, whose first stage can go metastable on the release.

Synthesis and the layout do not read ``-datapath_only``. The maximum
delay without clock latency, together with the false path for hold, gives
the same bound.

Place and route
---------------

The whole switch is far beyond 40,000 cells, so it is laid out unit by
unit. Each unit of ``syn/pnr/units.txt`` is laid out on its own at the
small build (``GftCfgSmall``), which sets the size of every unit whose size
depends on the build, from one layout configuration (``syn/pnr/config.mk``) and one
set of constraints (``syn/pnr/pnr.sdc``). To lay out a unit, run from the
repository root::

    make pnr U=<module>

The target synthesizes the unit at the slow corner against
``syn/pnr/pnr.sdc`` and hands the netlist to the stock OpenROAD flow on
the ``ihp-sg13g2`` platform, which takes it to a routed and filled layout
timed at the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners. The
SRAM macros that the netlist instantiates are read with their LEF, GDS and
Liberty files, and ``syn/pnr/pdn.tcl`` ties their supplies to the core grid
by Metal5 stripes across their Metal4 pins. The target then reads the
routed design again with ``syn/pnr/unit_report.tcl``, prints one summary
line, and fails when a net is left unrouted, when the router reports a
violation after its last pass, or when the worst setup or hold slack of
either corner is negative. Logs, reports and the layout are kept in
``build/pnr/<module>``, and the routed netlist is copied to
``build/pnr/<module>/final/<module>.v``. A run uses two threads, which you
can change with ``PNR_CORES``.

To lay out every unit of ``syn/pnr/units.txt``, run ``make pnr`` without
a unit. It runs ``PNR_JOBS`` layouts at once (as many as fit into the
cores at ``PNR_CORES`` threads each, unless set), proves each routed
netlist equal to its RTL in two steps (Routed units), adds one line a unit
to ``build/pnr/results.txt``, and fails when any unit misses or any proof
fails. ``PNR_UNITS`` replaces the list, to run part of it.

The constraints follow ``syn/unit.sdc``. They add a virtual clock for a
unit without a clock port, the APB clock, its ports and the exceptions of
the whole switch between the two clocks where a unit has them, and a
driving cell on every input.

=============================  =============================================
Setting                        Value
=============================  =============================================
Core clock ``clk``             12.5 ns, virtual for a unit without a clock
APB clock ``pclk``             20 ns, unrelated to ``clk``, where present
Between ``clk`` and ``pclk``   12.5 ns maximum without clock latency and no
                               hold check, both ways. ``rst_n`` is not timed
                               to ``pclk``, nor ``presetn`` to ``clk``
Clock uncertainty              0.25 ns, for setup and hold
Core ports                     2.5 ns maximum and 0.5 ns minimum on every
                               input and output, ``rst_n`` included
APB ports                      8.0 ns maximum and 0.5 ns minimum against
                               ``pclk``, ``presetn`` included
Input drive and output load    ``sg13g2_buf_2`` and 0.01 pF
=============================  =============================================

The core is sized for 40% utilization and placed at a density of 0.60,
with four exceptions:

* A unit below 300 cells gets a fixed core of 120 um, because the
  platform's power ring does not fit a smaller one.
* A unit without SRAM macros whose pins do not fit on the edges of such a
  core (counted at about 16 um² a cell) gets a square core with 0.25 um of
  side for every pin, because the pin placer fits about 1.1 pins in every
  um of die edge.
* The cut-through delay line gets a core of 800 um by 300 um, because its
  two SRAM macros are 703 um wide.
* ``gft_pkt_mem`` gets macro halos of 40 um instead of 20 um, because with
  20 um its global routing failed with congestion.

Timing repair keeps 0.2 ns of hold margin and 0.05 ns of setup margin.
Only the filler cells ``sg13g2_fill_1`` and ``sg13g2_fill_2`` are used,
because the decap cells break rule M1.b of the PDK. The violation count is
the router's own, after its last pass. KLayout's DRC and LVS decks of the
PDK were not run on these layouts.

Routed units
~~~~~~~~~~~~

Each routed netlist is checked against the RTL of its unit at the same
build with the equivalence check, in two steps::

    make equiv U=<module> CFG=GftCfgSmall \
      NETLIST=build/pnr/<module>/final/<module>.v HINTS=build/pnr/<module>/in/stages \
      EQ_VIA=build/pnr/<module>/in/<module>.v

The synthesized netlist that the layout started from is proved equal to
the RTL, and the routed netlist is then proved equal to that netlist
register by register. Both proofs must pass. Without ``EQ_VIA`` the command
makes the check in one step, and ``make pnr`` makes it in two. The flow keeps every register of the
synthesized netlist, with its cell and its name, and adds buffers and the
hold repair's delay cells around them, so the second step pairs the
registers by name. Use the two steps on a large unit, because a one-step
check can give no answer within its budget (``gft_cell_mgr`` had given none
after 11 minutes when it was stopped).

Every layout in the table but ``gft_frer`` routes every net and ends with
no router violation, and no setup or hold slack is negative at either
corner. Cells
counts the standard cells of the routed unit, with its buffers and clock
tree but without fill and tap cells. Equal means that the equivalence check
of the routed netlist exited with 0, in one step unless the column says
two. The commit is that of the RTL that was laid out. The layouts of
commits ``0fa6d6b``, ``bffa35d``, ``3b0d3a8`` and ``b868570`` were made in
a copy of that commit.

====================  ===========  =======  ======  ==========  =========  =========  =========
Unit                  Commit       Cells    Macros  Setup (ns)  Hold (ns)  Proof      RTL since
====================  ===========  =======  ======  ==========  =========  =========  =========
``gft_buf_arb``       ``603a0cc``  42       0       6.02/6.74   0.55/0.21  two steps  same
``gft_rmon_tap``      ``603a0cc``  270      0       6.26/8.30   0.26/0.21  two steps  same
``gft_egr_share``     ``603a0cc``  494      0       5.46/6.50   0.26/0.21  two steps  same
``gft_irq_ctrl``      ``603a0cc``  533      0       7.73/8.92   0.22/0.22  two steps  same
``gft_crc32``         ``603a0cc``  553      0       1.32/4.77   1.23/0.95  two steps  same
``gft_step_reg``      ``603a0cc``  600      0       8.86/9.38   0.26/0.26  two steps  same
``gft_time_reg``      ``603a0cc``  638      0       8.89/9.39   0.22/0.24  two steps  same
``gft_ing_order``     ``603a0cc``  750      0       5.43/6.49   0.28/0.20  two steps  same
``gft_seq_divider``   ``603a0cc``  1,017    0       4.77/7.67   0.30/0.21  two steps  same
``gft_ct_delay``      ``603a0cc``  1,095    2       6.35/8.68   0.19/0.21  two steps  same
``gft_apb_bridge``    ``603a0cc``  1,096    0       3.20/3.52   0.30/0.20  two steps  same
``gft_egr_shaper``    ``603a0cc``  1,504    0       1.89/6.55   0.23/0.19  two steps  same
``gft_vlan_table``    ``603a0cc``  1,646    2       2.86/8.49   0.19/0.21  two steps  same
``gft_mms_frag``      ``603a0cc``  1,808    0       3.60/5.75   0.24/0.20  two steps  same
``gft_tbl_port``      ``603a0cc``  1,848    0       6.79/7.06   0.40/0.21  two steps  same
``gft_ct_frer``       ``413c94c``  1,905    0       4.40/6.12   0.48/0.21  two steps  same
``gft_tx_fcs``        ``603a0cc``  2,147    0       2.77/6.84   0.26/0.20  two steps  same
``gft_ts_fifo``       ``603a0cc``  2,473    0       7.09/8.64   0.25/0.21  two steps  same
``gft_hdr_arb``       ``603a0cc``  2,743    0       3.24/5.58   0.58/0.22  two steps  same
``gft_gcl_scan``      ``603a0cc``  3,035    0       1.58/6.39   0.23/0.20  two steps  same
``gft_mac_rx``        ``603a0cc``  3,498    0       3.13/7.01   0.25/0.20  two steps  same
``gft_mac_tx``        ``603a0cc``  3,850    0       2.34/5.18   0.19/0.20  two steps  same
``gft_mms_rx``        ``603a0cc``  4,074    0       3.88/7.31   0.26/0.20  two steps  same
``gft_regs_table``    ``603a0cc``  4,285    0       6.25/6.84   0.28/0.21  two steps  same
``gft_cpu_port``      ``603a0cc``  4,699    0       5.31/6.56   0.30/0.20  two steps  same
``gft_gcl_tracker``   ``603a0cc``  5,627    0       1.37/4.78   0.23/0.19  two steps  same
``gft_ct_egress``     ``603a0cc``  5,648    0       5.81/6.90   0.28/0.18  two steps  same
``gft_parser``        ``603a0cc``  6,024    0       3.42/5.67   0.23/0.20  two steps  same
``gft_frer_update``   ``7cdb969``  7,014    0       0.89/4.60   1.12/0.90  two steps  same
``gft_pkt_mem``       ``603a0cc``  7,010    8       1.76/6.26   0.02/0.17  two steps  same
``gft_gcl_step``      ``603a0cc``  7,086    0       1.90/5.76   0.27/0.18  two steps  same
``gft_mms_tx``        ``603a0cc``  8,443    0       2.43/6.17   0.22/0.17  two steps  same
``gft_frame_editor``  ``603a0cc``  8,629    0       5.22/6.96   0.23/0.20  two steps  same
``gft_gcl_commit``    ``603a0cc``  9,252    0       1.99/6.52   0.23/0.18  two steps  same
``gft_egr_reader``    ``603a0cc``  9,352    0       4.74/6.28   0.27/0.20  two steps  same
``gft_timebase``      ``603a0cc``  9,402    0       1.95/6.47   0.24/0.18  two steps  same
``gft_ct_permit``     ``603a0cc``  9,823    0       1.49/5.67   0.22/0.20  two steps  same
``gft_queue_mgr``     ``603a0cc``  10,643   8       2.06/5.10   0.30/0.13  two steps  same
``gft_regs_port``     ``603a0cc``  11,810   0       4.65/7.79   0.25/0.19  two steps  same
``gft_egr_proj``      ``603a0cc``  12,143   0       1.28/5.07   0.21/0.20  two steps  same
``gft_regs_gcl``      ``603a0cc``  13,787   0       4.67/6.68   0.25/0.19  two steps  same
``gft_fdb``           ``603a0cc``  18,814   5       2.11/6.61   0.23/0.13  two steps  same
``gft_egr_sched``     ``603a0cc``  21,882   0       1.25/6.04   0.18/0.19  two steps  same
``gft_ing_writer``    ``23316d7``  27,247   0       3.60/5.91   0.31/0.18  two steps  same
``gft_rmon``          ``603a0cc``  29,509   2       3.75/7.33   0.18/0.10  two steps  same
``gft_psfp_meter``    ``603a0cc``  33,386   0       2.65/5.34   0.18/0.18  two steps  same
``gft_regs``          ``603a0cc``  35,860   0       3.25/7.25   0.46/0.18  two steps  same
``gft_cell_refs``     ``603a0cc``  44,085   0       1.13/4.73   0.42/0.19  two steps  same
``gft_psfp``          ``603a0cc``  46,528   0       2.99/5.50   0.34/0.14  two steps  same
``gft_cell_mgr``      ``603a0cc``  60,246   8       0.92/4.75   0.17/0.20  two steps  same
``gft_classifier``    ``603a0cc``  63,906   0       3.61/7.24   0.24/0.14  two steps  same
``gft_gcl_guard``     ``603a0cc``  85,237   0       0.98/4.84   0.34/0.18  two steps  same
``gft_fwd_pipe``      ``603a0cc``  101,817  7       1.24/5.10   0.37/0.08  two steps  same
``gft_gate_engine``   ``7cdb969``  115,095  0       0.58/4.58   0.43/0.17  two steps  same
``gft_frer_records``  ``7cdb969``  132,103  0       0.27/4.41   0.54/0.18  two steps  same
``gft_frer``          ``7cdb969``  182,382  21      -0.91/4.35  0.18/0.03  two steps  same
====================  ===========  =======  ======  ==========  =========  =========  =========

Every layout in the table has its unit's RTL of this release. Fifty-two
units were laid out and proved by one ``make pnr`` run with ``PNR_UNITS``
set to every unit but the four of FRER, on commit ``603a0cc``, and the units
whose RTL changed after it were laid out and proved again by ``make pnr``
on the commits given: ``gft_ing_writer`` on ``23316d7``, and
``gft_gate_engine``, ``gft_frer``, ``gft_frer_records`` and
``gft_frer_update`` on ``7cdb969``. ``gft_ct_frer`` was not laid out again,
and its RTL is the same as on its commit. No unit was laid out again after
commit ``7cdb969``, whose RTL is that of this release.

``gft_frer`` misses the clock at the slow corner by 0.91 ns with the setup
margin of 0.4 ns of ``syn/pnr/config.mk`` (Known issues). On commit
``9e16db5`` it missed by 0.57 ns, on a path from a record through the read
of the granted message's stream among every record into the outcome lane's
operation. Commit ``7cdb969`` takes that stream from the context's ring,
and the layout then missed by more on other paths, which were not
analysed. ``gft_frer_records`` meets the clock at a placement density of
0.50, set for it in ``syn/pnr/config.mk``.

Each unit is laid out with its default parameters, which are those of the
ports, so ``gft_egr_reader`` holds the resend queue and the soft reset
drops of a port's reader, and not the CPU port's reader, which keeps no
frame to its end. ``gft_cell_mgr`` works out its allocation, charge, link
and spare verdicts for every request ahead of the grant, so the grant only
selects among finished results, and its layout meets the clock. The RTL of
commit ``29d7af0`` was proved equal to that of commit ``413c94c`` at all
three builds.

Seven units exceed 40,000 cells in the synthesis of ``make pnr`` at the
small build: ``gft_frer`` (129,733 cells on commit ``793e19d``),
``gft_frer_records`` (105,836 on commit ``793e19d``), ``gft_fwd_pipe``
(70,435 on commit ``5219d0b``), ``gft_gate_engine`` (86,333 on commit
``d5ddfd1``), its guard band ``gft_gcl_guard`` (62,171 on the same commit),
``gft_classifier`` (45,695 on commit ``e526f2a``) and ``gft_cell_mgr``
(43,383 on commit ``3802933``).
``gft_fwd_pipe`` is laid out
whole and also as its submodules ``gft_hdr_arb``, ``gft_vlan_table``,
``gft_fdb``, ``gft_classifier`` and ``gft_ct_permit``, and ``gft_frer``
whole and as ``gft_frer_records`` and ``gft_frer_update``.
``gft_gate_engine`` is laid out whole and as its guard band
(``gft_gcl_guard``), which holds most of its cells in the per-class queues
of windows.
``gft_classifier`` and ``gft_cell_mgr`` are laid out whole, because the
small build is already the smallest and most of their logic lies outside
their submodules. The FRER records grew with rings that follow the end
queue (89,724 routed cells on commit ``3c92272``, 140,103 now).

The hold slack of ``gft_pkt_mem`` at the slow corner is 0.016 ns, and that
of the whole ``gft_fwd_pipe`` at the fast corner 0.08 ns. The hold repair
of ``gft_fwd_pipe`` after the clock tree stopped at its buffer limit after
inserting 16,609 buffers for 13,830 endpoints short of the margin, and the
repair after global routing then inserted 354 buffers for 592 endpoints.
Why the layout meets hold with the repair cut short was not analysed, so a
later change of the pipeline can miss hold again. Each layout took 1 to 24
minutes with two threads on a shared machine, and up to 41 minutes
(``gft_rmon``) under heavy load.

Netlist checks
--------------

Two checks are run on netlists besides timing. Neither is part of ``make
test``, because each needs a synthesized netlist.

Equivalence
~~~~~~~~~~~

The whole switch is too large to prove in one run, so each unit is proved
on its own. To prove one unit, run::

    make equiv U=<unit> CFG=<build>

The unit is synthesized against ``syn/unit.sdc`` with every register kept at
its own polarity, the RTL is written out as the reference, and the netlist
is proved to behave, from every power-up state, as the RTL does from some
power-up state. To prove another netlist of the unit, such as a routed one,
add ``NETLIST=<file>`` and, where the synthesis that made it kept its inner
stages, ``HINTS=<folder>``. Only a proof counts as a pass. A difference, or
no answer within the run's budget (``EQ_BUDGET_S``, 30 minutes unless set),
fails. ``make equiv-units CFG=<build>`` proves the units of ``EQ_UNITS`` in
turn and fails if any one fails.

To show that the check can fail, ``make equiv-fault U=<unit>`` turns one
NAND2 of a copy of the unit's netlist into a NOR2 and passes only when the
copy is found different. This is a deliberate test fault, made in
``build/eq_fault`` and never in the design. On ``gft_irq_ctrl`` the copy was
found different.

Units with unknown values in the RTL, such as an explicit ``'x`` or a read
past the end of an array, are proved with those values taken as free, and
the table says so. The SRAM macros are compared at their pins, and the
Macros column counts them. Units that hold ``pclk`` as well as ``clk`` are
proved with the check of clock and reset pulses turned off, so their
crossings are not judged.

On the default build, ``make equiv-units CFG=GftCfgDefault``, run once with
its own list and once with ``EQ_UNITS`` set to the remaining units, proved
every unit in the table equal. It was recorded in commit ``7cbe124``, and
``gft_ct_delay`` was proved with ``make equiv U=gft_ct_delay
CFG=GftCfgDefault`` on commit ``9237a4d``. The RTL of ``gft_irq_ctrl``,
``gft_apb_bridge``, ``gft_crc32``, ``gft_mac_rx``, ``gft_tx_fcs``,
``gft_timebase``, ``gft_seq_divider``, ``gft_buf_arb`` and ``gft_ct_delay``
is unchanged since, and every other unit of the table has changed. The
routed netlists of every unit at the small build were proved as well
(Place and route).

====================  ======  =============================
Unit                  Macros  Notes
====================  ======  =============================
``gft_irq_ctrl``      0       -
``gft_apb_bridge``    0       two clocks, pulses not judged
``gft_crc32``         0       -
``gft_mac_rx``        0       unknowns free
``gft_tx_fcs``        0       unknowns free
``gft_mac_tx``        0       unknowns free
``gft_ts_fifo``       0       -
``gft_timebase``      0       unknowns free
``gft_seq_divider``   0       -
``gft_gcl_scan``      0       -
``gft_gcl_tracker``   0       -
``gft_gcl_guard``     0       unknowns free
``gft_gcl_commit``    0       unknowns free
``gft_cell_mgr``      8       unknowns free
``gft_queue_mgr``     18      unknowns free
``gft_regs_port``     0       unknowns free
``gft_regs_gcl``      0       unknowns free
``gft_rmon``          2       -
``gft_gate_engine``   1       unknowns free
``gft_parser``        0       -
``gft_mms_rx``        0       -
``gft_cpu_port``      0       unknowns free
``gft_hdr_arb``       0       -
``gft_fdb``           5       unknowns free
``gft_vlan_table``    2       unknowns free
``gft_classifier``    10      unknowns free
``gft_fwd_pipe``      17      unknowns free
``gft_psfp``          9       unknowns free
``gft_frer_update``   0       unknowns free
``gft_frer``          22      unknowns free
``gft_buf_arb``       0       -
``gft_ing_writer``    0       unknowns free
``gft_pkt_mem``       8       unknowns free
``gft_egr_reader``    0       unknowns free
``gft_egr_shaper``    0       -
``gft_egr_sched``     0       unknowns free
``gft_frame_editor``  0       unknowns free
``gft_mms_tx``        0       unknowns free
``gft_rmon_tap``      0       -
``gft_regs``          0       unknowns free
``gft_ct_permit``     0       -
``gft_ct_delay``      2       -
``gft_ct_egress``     0       unknowns free
``gft_ct_frer``       0       -
====================  ======  =============================

On the large build, ``make equiv-units CFG=GftCfgLarge EQ_BUDGET_S=900``,
recorded in commit ``feacfd0``, proved ``gft_timebase``,
``gft_gcl_tracker``, ``gft_gcl_guard``, ``gft_gcl_commit``,
``gft_queue_mgr``, ``gft_regs_gcl`` and ``gft_regs_port`` equal. Of these
only ``gft_timebase`` has the RTL of this release. In that run
``gft_cell_mgr`` gave no answer within the 900 s budget, which counts as a
failure. It was then proved equal in about 8.5 minutes by ``make equiv
U=gft_cell_mgr CFG=GftCfgLarge EQ_BUDGET_S=4500 EQ_THREADS=2`` in a copy of
commit ``b868570``, whose cell manager is that of this release (69,439
cells, 5,872 of them registers, and 8 macros compared at their pins). No
other unit was proved on the large build, because the run of ``make
equiv-units`` was stopped before its last unit, ``gft_gate_engine``. The
small build was proved only through the routed netlists.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls CFG=<build>`` runs the top-level test ``acceptance`` on the
netlist of ``make synth CFG=<build>`` in the simulator. The netlist runs
with the PDK's standard cell models, with their timing paths off, and with
simulation models of the SRAM macros in ``dv/gls``. Every register and
every macro starts unknown. A wrapper in ``dv/gls`` takes the place of the
RTL top in the testbench, so the test, its stimulus and its checks against
the reference model are those of ``make top TEST=acceptance``. Set
``GLS_TEST`` to run another test and ``GLS_NETLIST`` for another netlist.
Run without settings, ``make gls`` takes the default build, seed 1 and the
test ``acceptance``, and reads ``build/syn/gft_switch.GftCfgDefault.v``,
which only ``make synth`` of the same working copy writes. It fails at once
when that file is missing.

From the fourth clock edge after each reset is released, the wrapper checks
on every edge that these outputs are known:

==========================================  ===============================
Outputs                                     Judged
==========================================  ===============================
``tx_valid``, ``tx_ctrl``, ``s_tready``,    Every core clock edge
``m_tvalid``, ``irq``, ``pps``
``m_tkeep``, ``m_tlast``                    Core clock edges with
                                            ``m_tvalid`` high
``pready``, ``pslverr``                     Every APB clock edge
==========================================  ===============================

``m_tkeep`` and ``m_tlast`` come from the extraction FIFO's storage, which
has no reset, so they stay unknown until the first word is written. They
mean nothing while ``m_tvalid`` is low. The data outputs (``tx_data``,
``m_tdata`` and ``prdata``) are not judged. The run passes when the
simulator exits with 0, the test reports no failed check and the wrapper
reports no unknown control output.

To start the netlist from both resets held low at time zero, with no
falling edge, run the top-level test ``reset_power_on`` on it::

    make gls CFG=GftCfgDefault GLS_TEST=reset_power_on

The testbench then starts ``rst_n`` and ``presetn`` at 0 and checks that
neither falls. The wrapper takes a reset from the clock edges seen while
it is low as well as from its falling edge, so it judges the outputs from
the fourth edge after the release in this test too.

Keep the C code that the simulator links free of ``dlopen`` and ``dlsym``.
The simulator takes a library that imports them to reach every signal, and
then falls back to a far slower mode and replays the run from its start,
which the gate-level script reports. The reference model computes the
CRC-32 itself for this reason.

On commit ``e526f2a`` the netlists of ``make synth`` on the default build
(1,343,613 cells) and on the large build (2,680,166 cells, ``SYNTH_THREADS=3``)
were run with seed 1, once with each test. Every run ended with the
script's pass line. The default runs took about 4 and 2.5 minutes and the
large runs about 9 and 4 minutes on a shared machine, and the simulator held
about 4.2 GB while running ``acceptance`` on the large build. The small
build's netlist was not simulated, and the RTL has changed since that commit
in the units listed under Whole switch.

=====================================  ====================  ====================
Check                                  ``GftCfgDefault``     ``GftCfgLarge``
=====================================  ====================  ====================
``acceptance``, checks passed          266, none failed      290, none failed
``acceptance``, last cycle             18,104                19,370
Core control outputs, edges judged     18,090, none unknown  19,356, none unknown
APB control outputs, edges judged      11,305, none unknown  12,097, none unknown
``reset_power_on``, checks passed      71, none failed       95, none failed
``reset_power_on``, last cycle         6,012                 6,156
Core control outputs, edges judged     5,998, none unknown   6,142, none unknown
APB control outputs, edges judged      3,748, none unknown   3,838, none unknown
=====================================  ====================  ====================

Time distribution
-----------------

The time base's state, its step phases and the port configuration no longer
drive the units straight. Each port slice, the CPU port group (CPU port,
its writer and scheduler), the forwarding pipeline, FRER, the queue
manager, the stream gate engine, the commit unit and the register block
takes the time through a register of its own (``gft_time_reg``), and every
unit that reads the step takes it through another (``gft_step_reg``).
Commit ``d70363e`` also registered ``gft_port_cfg_t`` at each slice, which
let a scheduler pick a preemptable frame just after ``PREEMPT_EN`` was
cleared, so the configuration again reaches the slice straight. The time
and step
registers carry the ``keep`` attribute, so that synthesis does not join the
equal copies back into one register that drives the whole die.

The time base runs its state one cycle ahead of the time that it
distributes. It leaves reset at the time of the first cycle, one start
increment (12.5 ns) on from 0, and registers ``pps`` and the slew left once
more, so every unit sees behind its input register the same time in the
same cycle as before. Gate changes, timestamps, the time read from
``TB_TIME_*`` and the guard band keep their cycle. A load takes its
difference from the time that the units see.

A step keeps its two phases, but the units see ``pending`` and ``apply`` one
cycle later, and the AND of the readiness of every engine and scheduler is
registered at the top before the time base takes it. A gate engine therefore
sees the apply three cycles after the cycle in which it reported ready, and
reports ready only while no change of its shadow list falls within the next
26 ns and no swap of its running list within the next 66 ns. A scheduler's
readiness, an idle line while the step is pending, is registered in its
slice.

These paths still cross a unit boundary without a register:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Budget and reason
   * - Gate engine readiness to the top register
     - The engine's ``step_ready`` is combinational from ``now``, its shadow
       state and three 32-bit compares. The unit meets 12.5 ns with the
       unit constraints' 2.5 ns on each side (0.25 ns to spare on commit
       ``d70363e``) and misses 10.0 ns on this path (Unit results at
       10.0 ns). A register in the engine would add a cycle to the window in
       which the shadow must not change, which holds steps back under short
       lists (TDS-01 of the design review).
   * - Port configuration into the slice
     - ``gft_port_cfg_t`` reaches the slice straight from the registers of
       ``gft_regs``, as before.

The registers added are 159 bits of time in every copy, 66 bits of step
in the copies that read it, the scheduler's readiness in each slice, 97
bits in the time base (the time that the units see, for a load, ``pps``
and the slew left) and the readiness at the top: 3,283 bits on the default
build and 5,091 on the large build. Commit ``d70363e`` had 447 bits of port
configuration more in each slice. The time registers keep all their bits, also those that a
unit does not read.


Pipelining for timing
---------------------

These units were pipelined to meet the clock. Each keeps its function, and
the table gives what the pipelining moves at the unit's boundary.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Unit
     - Path
     - Effect at the boundary
   * - ``gft_queue_mgr``
     - Admission of a request against the queue limits
     - Admission takes two stages. ``enq_rsp``, ``ref_add``, refusal drop
       events and the new head appear three cycles after the cycle in which
       ``enq_ready`` is high. A request whose class and destination mask
       meet those of the request taken in the cycle before waits one cycle.
       The admission settings of ``sw_cfg`` take effect one cycle after
       they change.
   * - ``gft_cell_mgr``
     - Class charges
     - The class and pool flags are registered from the class counts, so a
       request that touches the class counts waits out the cycle after a
       class grant. Cells that return to the free list in the two cycles
       before a request may still count as held when it is judged.
   * - ``gft_mac_rx``
     - Port word to the receive CRC
     - None at the ports. The word is registered before it is folded into
       the CRC, and the check at the frame's end folds in the last word
       itself.
   * - ``gft_crc32``
     - Port word to the receive CRC
     - None. ``keep`` must be contiguous from lane 0, as on every word
       stream.
   * - ``gft_ing_writer``
     - Cell manager release arbiter through ``drop_ev_valid`` to the port
       counters
     - ``drop_ev_valid`` and ``drop_ev`` are registered and appear one cycle
       after the frame's release.
   * - ``gft_seq_divider``
     - The 33-bit trial subtract of every quotient bit
     - The subtract is split into two halves on alternate cycles, so a
       64-bit division takes 128 cycles after ``start``.
   * - ``gft_timebase``
     - Load time conversion, the step's magnitude into the divider, and the
       signed split of the step into ``pps``
     - The load time and the step difference are worked out 16 bits per
       cycle, and the signed split is registered when the divider is done.
       ``step.pending`` rises five cycles after a step request and nine
       after a load request, and the earliest apply comes 136 cycles after
       a step request and 140 after a load request. The units see each
       phase one cycle later behind their input registers, and the
       readiness reaches the time base a cycle late. A step therefore stays
       pending about 160 cycles (2 us) when the engines must divide. The
       specification sets no limit on it.
   * - ``gft_gcl_commit``
     - Conversion of the base to nanoseconds and the dividend of a passed
       base
     - The base is converted in four cycles, one 16-bit column sum each, and
       the dividend is registered. The time from which a passed base is
       advanced is taken five cycles after the request, and a passed base is
       handed to its engine about 137 cycles after the request, which still
       leaves more than 500 ns before S0. One resolver serves every engine,
       so commits queued for several engines at once are resolved one after
       another at this pace.
   * - ``gft_gate_engine``
     - Placing the stepped cycle, and the end of entry 0 of a pending list
     - Each 64-bit sum of the step placement runs one 16-bit chunk per
       cycle, and the 32-bit cycle start and the start before it take two
       chunks. This delays ``step_ready`` by 7 cycles when the stepped time
       lies within a cycle of the anchor, and by 9 cycles plus the divider's
       64 extra cycles when it needs a division. Entry 0 of a pending list
       is ready one cycle later than without the pipelining.
   * - ``gft_frer``
     - Row bypass compare into the recovery update
     - None. The bypass select is registered a cycle ahead.
   * - ``gft_psfp_meter``
     - Microsecond time through the elapsed time into the 12 x 32-bit fill
       product of the header colour, and the 46-bit fill, limit and charge
       of the write-back
     - None at the ports of ``gft_psfp``, whose answer comes ``PsfpLatency``
       (4) cycles after the request, also for requests in consecutive
       cycles. The write-back takes five stages, and every sum is split at
       bit 16 so that no carry crosses more than 32 bits in a cycle. A
       charge is seen by headers from the fourth cycle after it is taken,
       and a row write from the third. A charge or refresh step waits while
       an operation on the same row is in the pipeline, at most four cycles,
       so no level is passed between stages.
