Timing
======

The switch runs on one core clock of 12.5 ns (80 MHz). Every unit must meet
it at the slow corner of IHP SG13G2 (1.08 V, 125 °C), with the SRAM macros
that the RAM wrappers choose. The figures on this page are estimates made
by synthesis, which places no cells and routes no wires. They are not
signed-off layout figures, and a layout will lose some of the slack shown.

Unit constraints
----------------

Each unit is synthesized on its own against ``syn/unit.sdc``. Its ports are
taken to meet flops of the neighbouring units, so every input and every
output is given 2.5 ns of the cycle for the neighbour's clock-to-output and
the wires between them.

=======================  =============================================
Setting                  Value
=======================  =============================================
Clock period             12.5 ns
Clock uncertainty        0.25 ns
Input delay              2.5 ns maximum, 0.5 ns minimum, every input
Output delay             2.5 ns maximum, 0.5 ns minimum, every output
Output load              0.01 pF
=======================  =============================================

A path that enters a unit and leaves it again without a flop therefore has
7.25 ns inside the unit. Such paths (``hdr`` to ``hdr_ready`` in the header
pipeline, ``enq_valid`` to ``enq_ready`` in the queue manager) chain across
units at the top, where only the whole design can time them.

To measure a unit, run from the repository root::

    make synth-one SYNTH_TOP=<module> CFG=<build>

Synthesis reads the design file list ``rtl/gft.f``, all SRAM macro libraries
at the slow corner and the unit constraints, and prints the estimated slack
and the latest path at the end of its run. The netlist is written to
``build/syn/<module>.v``.

Results
-------

Every figure below is the estimated slack in ns at the slow corner, measured
by ``make synth-one SYNTH_TOP=<unit> CFG=<build>`` with the build named in
the column heading. A negative figure is a missed clock. The default-build
figures of ``gft_gcl_scan``, ``gft_gcl_tracker``, ``gft_gcl_guard`` and
``gft_gcl_step`` are from the pipelined gate engine of this release, and
their small and large figures are from the design before it, which was not
run again.

Synthesis spends any time left on a path to save area, so a unit that meets
the clock usually shows a slack of a few tens of picoseconds. The same runs
also estimate the slack of a build for speed, which is 2.6 ns or more for
every unit except ``gft_frer`` (large build), ``gft_frer_update`` (default
and large builds) and ``gft_gcl_tracker``, for which the runs give no such
figure.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20

   * - Unit
     - ``CFG=GftCfgDefault``
     - ``CFG=GftCfgSmall``
     - ``CFG=GftCfgLarge``
   * - ``gft_mac_rx``
     - 0.008
     - 0.008
     - 0.008
   * - ``gft_crc32``
     - 0.01
     - 0.01
     - 0.01
   * - ``gft_mms_rx``
     - 0.15
     - 0.15
     - 0.15
   * - ``gft_parser``
     - 0.49
     - 0.49
     - 0.49
   * - ``gft_cpu_port``
     - 1.40
     - 1.40
     - 1.40
   * - ``gft_hdr_arb``
     - 0.01
     - 0.10
     - 0.03
   * - ``gft_fdb``
     - 0.12
     - 0.12
     - 0.12
   * - ``gft_vlan_table``
     - 2.75
     - 2.75
     - 2.74
   * - ``gft_classifier``
     - 0.22
     - 0.06
     - 0.52
   * - ``gft_fwd_pipe``
     - 0.03
     - 0.20
     - 0.11
   * - ``gft_psfp``
     - 5.55
     - 1.66
     - 6.60
   * - ``gft_frer``
     - 0.01
     - 0.08
     - 0.14
   * - ``gft_frer_update``
     - 0.05
     - 0.02
     - 0.03
   * - ``gft_frer`` at 10.5 ns
     - Not run
     - Not run
     - 0.03
   * - ``gft_frer`` at 9.5 ns
     - Not run
     - Not run
     - -2.83
   * - ``gft_frer`` at 11.5 ns, before the shorter update stage
     - Not run
     - Not run
     - -0.59
   * - ``gft_buf_arb``
     - 5.93
     - 5.93
     - 5.93
   * - ``gft_ing_writer``
     - 0.13
     - 1.62
     - 1.88
   * - ``gft_cell_mgr``
     - 0.03
     - 0.08
     - 0.06
   * - ``gft_queue_mgr``
     - 0.23
     - 0.06
     - 0.21
   * - ``gft_pkt_mem``
     - 1.68
     - 2.68
     - 0.03
   * - ``gft_egr_reader``
     - 3.80
     - 3.04
     - 1.40
   * - ``gft_egr_sched``
     - 0.06
     - Not run
     - Not run
   * - ``gft_egr_sched``, before the pipelined projection
     - 0.24
     - 0.007
     - 0.008
   * - ``gft_frame_editor``
     - 0.44
     - 0.44
     - 0.44
   * - ``gft_tx_fcs``
     - 0.10
     - 0.10
     - 0.10
   * - ``gft_mms_tx``
     - 0.21
     - 0.21
     - 0.21
   * - ``gft_mac_tx``
     - 0.06
     - 0.06
     - 0.06
   * - ``gft_timebase``
     - 0.02
     - 0.02
     - 0.02
   * - ``gft_ts_fifo``
     - 5.73
     - 5.73
     - 5.73
   * - ``gft_seq_divider``
     - 4.27
     - 4.27
     - 4.27
   * - ``gft_gcl_scan``
     - 0.04
     - 0.05
     - 0.05
   * - ``gft_gcl_tracker``
     - 0.08
     - 0.002
     - 0.002
   * - ``gft_gcl_guard``
     - 0.07
     - 0.12
     - 0.12
   * - ``gft_gcl_step``
     - 0.03
     - not run
     - not run
   * - ``gft_gate_engine``
     - 0.16
     - 0.06
     - 0.04
   * - ``gft_gcl_commit``
     - 0.11
     - 0.16
     - 0.16
   * - ``gft_apb_bridge``
     - 6.42
     - 6.42
     - 6.42
   * - ``gft_irq_ctrl``
     - 7.96
     - 7.96
     - 7.96
   * - ``gft_regs_port``
     - 0.46
     - 0.42
     - 0.05
   * - ``gft_regs_gcl``
     - 0.01
     - 0.09
     - 0.14
   * - ``gft_regs``
     - 0.01
     - 0.07
     - 0.08
   * - ``gft_rmon_tap``
     - 6.16
     - 6.16
     - 6.16
   * - ``gft_rmon``
     - 0.47
     - 0.08
     - 0.57

The rows at 11.5 ns and below measure how much of the cycle FRER really
needs, because a run at 12.5 ns spends any spare time on area. They were
made with a copy of ``syn/unit.sdc`` whose clock period was changed::

    make synth-one SYNTH_TOP=gft_frer CFG=GftCfgLarge SYNTH_SDC=<that copy>

Before the update stage was shortened the unit missed 11.5 ns by 0.59 ns,
so it had about 0.4 ns of real slack at 12.5 ns, and its latest path ran
from the operation register through the window update into the 64-bit
out-of-order counter. In that design the whole switch of the large build
missed the clock by 0.18 ns on this path (Targets missed in
``doc/known_issues.rst``), so the whole netlist took about 0.6 ns more
than the unit alone. The update stage now takes a record's stream and
number from the issue stage, chooses the operation's record and free places
aside a stage earlier, adds a counter's step to its low 16 bits while the
upper bits are incremented from the row alone, and compares the latent
balance against both signs without negating it. The recovery rule no
longer compares a header's number with the newest accepted number, so that
subtraction and its row field have left the stage as well, and the places
aside are kept only for the contexts that cut through. The unit of this
release meets 10.5 ns with 0.03 ns to spare (105,841 cells), so it keeps
about 2 ns at 12.5 ns. With the 0.6 ns that the whole netlist took on this
path before, the whole switch would leave FRER about 1.4 ns, an estimate
that no whole run has checked. The unit's latest path at 10.5 ns runs from
the row bypass select through the window update into the row register of
the write stage. At 9.5 ns synthesis found the clock out of reach and gave
up on the rest of the netlist, so that figure only tells that the unit
needs more than 9.5 ns, on a path from the operation register to the row
register. An earlier state of this release, whose record reads were still
indexed, met 11.0 ns with 0.04 ns to spare and missed 9.5 ns by 0.04 ns,
on paths from an end message input through the issue stage's grant into
the operation register. The whole switch was not synthesized again with
this design, and the 12.5 ns figures of ``gft_frer`` in the table are from
the design before these changes.

The scheduler's projected free time took the latest of five times in three
compare and select levels behind the pending pick count, and then added the
step, in one cycle. Its fit checks added the wire time to the latest of two
or three times before comparing with the gate's close, and the shaper
multiplied the idle slope by 25 in front of four 38-bit sums and compares.
The projection now takes three cycles with one compare a cycle, each fit
check is one three-input sum against the close, and the shaper registers
the slope's increment and forms every sum and compare from the credit at
once. The default row of ``gft_egr_sched`` before the change is from the
same design with the early end of a handed-back frame, and the small and
large figures of that row from earlier runs. ``make synth-one
SYNTH_TOP=gft_egr_sched CFG=GftCfgDefault`` gave these figures, the unit
with its shaper and projection. The last column adds the naming of the
preemptable head for its read-ahead and its ranking, measured on commit
8fb4d20, before a held resend was named and before the freeing of the
preemptable line at its last frame's end was taken back.

==========================  ===============  ===============  ===================
Figure                      Before           Pipelined        With the read-ahead
==========================  ===============  ===============  ===================
Cells (registers)           23,982 (1,830)   25,922 (2,142)   27,174 (2,196)
Slack at 12.5 ns            0.24 ns          0.04 ns          0.06 ns
Spare for a speed build     3.46 ns          3.99 ns          3.82 ns
Latest path                 ``now`` to       ``now`` to       ``step`` to
                            ``cur_fin``      ``window_p_q``   ``pend_start``
==========================  ===============  ===============  ===================

The slack at 12.5 ns is what is left after synthesis spent the rest on
area, so the spare time of a build for speed is the figure that shows the
shorter logic. Every latest path starts at a unit input with its 2.5 ns
input delay. The whole switch was not synthesized again after the change.

The merge sublayer transmitter sums the fragment end time for the
scheduler (``pre_frag_end_ns``) a cycle after the fragmenter has found the
bytes up to its next allowed boundary. The fragmenter registers a bound on
that distance that holds for the cycle it was found in and the next one, so
the figure is never earlier than before. The boundary search, with its
compares and selects on 12-bit counts, and the 32-bit sum with the time
are now in separate cycles. ``make synth-one SYNTH_TOP=gft_mms_tx`` gives
the same figures on the three builds, because the unit has no build
parameter:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - RTL
     - Cells (registers)
     - Slack (ns)
     - Build for speed (ns)
     - Latest path
   * - Before the change
     - 5,565 (800)
     - 0.02
     - 4.43
     - ``port_cfg`` to ``pre_fin_ns``
   * - After the change
     - 5,691 (813)
     - 0.21
     - 4.44
     - ``port_cfg`` to ``pre_fin_ns``

The fragment end time was not the latest path of the unit run before the
change either, so these runs do not show the gain on it. It was the latest
path of the whole switch in the default run of commit 378cd65, and the
whole switch was not synthesized again with the change. The latest path
of the unit, the latest last byte of the preemptable mPackets
(``pre_fin_ns``), still sums the byte counts of the pipeline and adds the
time in one cycle. It was not pipelined, because the early end holds it to
25 ns of the true end, which a figure a cycle late would not meet.

Every unit meets the clock in all three builds. The APB side of
``gft_apb_bridge`` runs on ``pclk``, which the unit constraints do not
create, so only its core-clock half is timed here.

Gate engine area
----------------

A gate engine follows its list on the low 32 bits of the time. Its trackers,
the guard band's walker and rescan, and their bounds compare times by signed
32-bit differences, which hold while the times lie within 2^31 ns of each
other. Full 64-bit times remain only in the step placement
(``gft_gcl_step``), in the copy of a pending change time, and in the
compares that flag a change time within 2^30 ns of the time and of the
stepped time. This limit is why the specification supports cycle times up
to 2^29 ns. The pending swap (change time, end of its first cycle, the point
from which an old cycle is held off, and its list) is held once in the
engine, and each tracker and scanner keeps only a flag that it is still
ahead. The start of a tracker's running cycle is not kept, because it lies
one cycle time before the cycle end. The table gives the cells of one
engine on the default build (256 entries, so the list RAM is a macro and
not counted), measured with::

    make synth-one SYNTH_TOP=gft_gate_engine CFG=GftCfgDefault

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Engine
     - Cells
     - Registers
   * - 64-bit times, one entry fetched ahead
     - 32,956
     - 4,199
   * - 64-bit times, two entries fetched ahead
     - 36,621
     - 4,158
   * - 32-bit times, two entries fetched ahead
     - 27,961
     - 3,039
   * - The same, with the pending swap held once and the long paths
       pipelined
     - 25,105
     - 2,700

The second fetched entry, which keeps a change that follows a short
remainder within one cycle of its time, costs about 3,700 cells. Registers
fell from 3,039 to 2,700, although the pipelining adds about 360 of them
(the kept fetch of each tracker, the change time less the step, the next
cycle time of each scanner and the guard band's restart bound). Nine engines of
this size come to about 226,000 cells. The figures are for 8 gates, and the
stream gate engine, with 16 gates, was not measured on its own. The same
command gives 28,097 cells (3,409 registers) on the small build, where the
8-entry list is held in flops, and 25,121 (2,702 registers) on the large
build, from 31,125 and 28,104 before. Synthesis trades spare time for area,
so two runs of nearly the same RTL differed by about 400 cells.

Gate engine paths
-----------------

Each cycle of the gate engine holds at most one carry of 32 bits, with
compares placed side by side and their results picked by multiplexers:

* The flags of a change time within 2^30 ns of the time (``main_near``,
  ``shadow_near`` and the flag of an arriving swap) subtract the low halves
  of the two times and both possible differences of the high halves at
  once. The stepped timeline compares a registered copy of the change time
  less the step.
* A tracker keeps the start and limit of a fetch from the cycle the read
  is issued, and the room between them from the cycle after, so that the
  returned row needs only its compare with the room and its sum with the
  start.
* The guard band compares the three registered candidates for the event
  after a transition (the end of the next or second entry, or of the new
  list's entry 0) and the change time with the walker's position and with
  each other, and picks the results by the kind of transition. An arriving
  swap cuts each bound by one compare with its change time.

The unit synthesis above meets the clock with 0.16 ns to spare on the
default build, 0.06 ns on the small build and 0.04 ns on the large build.
The whole switch was not synthesized again with this engine.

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
(``.ends.txt``) and the latest path in full (``.path.txt``). On a shared
eight-core machine with ``SYNTH_THREADS=2``, a run took about 23 minutes on
the default build and 40 minutes or more on the large build. With
``SYNTH_THREADS=4`` a default run took 3 to 17 minutes, depending on the
load. On commit 378cd65 both targets gave the same cells, slack and latest
path.

The first rows name the commit that each run was made on.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 48

   * - Command
     - Cells (registers)
     - Slack (ns)
     - Latest path
   * - ``make synth CFG=GftCfgDefault``, commit 9293e18
     - 1,343,613 (203,790)
     - -1.99
     - Pending pick count (bit 1) to the finish time of the projection
       (bit 31) in the scheduler of port 2
   * - ``make synth CFG=GftCfgLarge SYNTH_THREADS=3``, commit 9293e18
     - 2,680,166 (448,564)
     - -2.80
     - State of the time base (bit 0) to the projected free time (bit 31)
       in the scheduler of port 0
   * - ``make synth CFG=GftCfgDefault``, commit 28be5ba
     - 1,253,225 (185,330)
     - -2.53
     - State of the gate lists' commit unit (bit 0) to the change time it
       places (bit 63)
   * - ``make synth CFG=GftCfgDefault``, commit 1bd007c
     - 1,275,316 (184,599)
     - -3.18
     - Pending pick count (bit 1) to the projected free time (bit 28) in
       the scheduler of port 4
   * - ``make synth CFG=GftCfgLarge SYNTH_THREADS=3``, commit 9237a4d
     - 2,382,250 (379,746)
     - -1.22
     - Linear time of the time base (bit 7) to the express eligibility of
       class 0 in the scheduler of port 10
   * - ``make synth-paths CFG=GftCfgDefault``, commit 7c2b88f
     - 1,348,496 (205,174)
     - -3.42
     - Pending pick count (bit 1) to the projected free time (bit 16) in
       the scheduler of port 2
   * - ``make synth CFG=GftCfgLarge``, commit 7c2b88f
     - 2,532,574 (419,508)
     - -0.18
     - FRER's operation register (bit 166) to its row register (bit 318) in
       the update stage
   * - ``make synth CFG=GftCfgDefault``, commit 378cd65
     - 1,347,043 (205,270)
     - -1.77
     - Byte count of the fragmenter (bit 3) to the end time of the
       preemptable fragment (bit 29) in the merge transmitter of port 0
   * - ``make synth CFG=GftCfgDefault``, commit e46a9db
     - 1,348,143 (204,967)
     - -1.72
     - Shaper slope register of the port registers (bit 40) to the credit
       of class 2 in the shaper of port 0
   * - ``make synth CFG=GftCfgDefault``
     - 1,348,661 (204,961)
     - -1.65
     - Microsecond time of the stream filter's meter (bit 1) to the excess
       of its colour fill (bit 36)
   * - ``make synth CFG=GftCfgLarge``
     - 2,531,173 (419,297)
     - -0.02
     - FRER's operation register (bit 166) to its row register (bit 295) in
       the update stage
   * - ``make synth CFG=GftCfgDefault``, before the last changes
     - 1,270,251 (200,228)
     - 0.11
     - Linear time of the time base (bit 6) to the near flag of the main
       tracker in the gate engine of port 3
   * - ``make synth CFG=GftCfgLarge``, before the last changes
     - 2,440,743 (412,625)
     - -4.48
     - Registered end of the preemptable fragment (bit 0) in the scheduler
       of port 14 to its projected free time (bit 29)
   * - ``make synth CFG=GftCfgDefault``, earlier design
     - 1,222,803 (193,560)
     - 0.18
     - Registered transmit free flag of the scheduler of port 5 to its
       projected free time
   * - ``make synth CFG=GftCfgLarge``, earlier design
     - 2,358,217 (398,275)
     - -0.26
     - Registered transmit free time (bit 1) in the scheduler of port 0 to
       the projected free time of the scheduler of port 10

Synthesis builds and sizes every unit against an estimate of its own
wires, and in the default runs of commits 378cd65 and 7c2b88f that estimate
meets the clock in every module, with 0.004 ns to 0.39 ns to spare at the top
(``gft_switch.<build>.estimate.txt`` of ``make synth-paths``). The slack
that ``make synth`` prints comes from a second timing of the whole flat
netlist, with wires drawn from its whole area and less repair. A path
loses more there the more cells and wires it passes, so a deep path that
met its own estimate with little to spare, because synthesis spent the
rest on area, misses by 2 ns or more whatever unit it lies in. This is why
the stream filter's meter, which meets the clock alone, gave the latest
path of the run in the seventh row. Its colour path ran from a 12-bit
subtract into a 12 x 32-bit product with a 44-bit carry in one cycle, and
its write-back added, limited and charged 46-bit levels in the next. The
path that comes out last moves between units with small changes
elsewhere, as the default rows of this release show. With the meter unchanged (commit
e46a9db) it was the shaper's credit. After the meter was pipelined
(commit 378cd65), no path of its colour fill or write-back was among the
200 latest endpoints of ``make synth-paths``, and the meter's latest were
the read enables of its state RAM, reached from the charge round-robin
through the new row compare. Commit 7c2b88f takes that compare off the
read pins, and no meter endpoint is among the 200 latest of its run,
whose latest path is in the scheduler's projection. On the large build
the latest path of commit 7c2b88f stays in FRER's update stage.

On commit ``e526f2a``, whose RTL is that of commit ``9293e18``, ``make
synth`` gave the cells, slack and latest path of the first two rows again
on both builds.

The first two rows are the first runs with the delay lines in SRAM macros
(16 of 64 x 32 two-port on the default build, 32 on the large build), on
the same RTL. Against the runs of commit 7c2b88f the default build has
73,180 fewer cells and 20,575 fewer registers and the large build 150,324
and 39,762 fewer, most of them the lines' flops, although about a hundred
other commits lie between them. On a shared machine the default run took
7.5 minutes with ``SYNTH_THREADS=4`` and at most 3.4 GB of memory, and the
large run 18.5 minutes with ``SYNTH_THREADS=3`` and at most 7.8 GB. The
default build's latest path stays in the scheduler's projection. On the
large build it moves from FRER's update stage into the scheduler of port
10, and the miss grows from 0.18 ns to 1.22 ns.

The seventh and eighth rows were measured before this release's changes to
the meter and to the merge sublayer receiver, with ``SYNTH_THREADS=3`` on a
machine shared with a test run (about 40 minutes for the large build and
20 for the default build). Both builds miss the clock. On the large build
the scheduler's projection no longer leads, since its projected free time
is taken from registered tails of the pending picks, and the latest path
is in FRER's update stage. A large run made in between, before the
changes to FRER and the merge sublayer transmitter, missed by 0.40 ns on
the same FRER path. On the default build the latest path is in the stream
filter's meter, whose RTL did not change since the run of the ninth row,
which met the clock.

The ninth and tenth rows were measured on the design before the registered
tails and this release's last changes to FRER, the scheduler's read-ahead
and the merge sublayer. When one path misses by as much as the tenth
row's, synthesis stops aiming at the clock and other paths may miss by as
much as the worst, so only the latest path of that run is meaningful.

The last two rows are kept for comparison. They were made on the design
before the previous release's changes to FRER, the counters, the merge
sublayer, the cut-through path and the frame editor. No timing exception
was added.

At about 900,000 cells and more, a run that misses times the whole design
with wires drawn from its whole area, so these figures are far more
pessimistic than the unit runs, in which every unit meets the clock. Such
a run also rebuilds any path that meets the clock in its own module at the
least area, often as a ripple sum, and then times it with the longer wires
of the whole, so a carry that crosses 33 bits or more in one cycle can miss
by 2 to 4 ns. The layout flow takes the design unit by unit.

Cells by unit
~~~~~~~~~~~~~

To see where the cells of the whole switch lie, run::

    make synth-units CFG=<build>

The target runs the synthesis of ``make synth`` with every module kept as
its own cell group after a flat optimization, and sums the cell statistics
of each unit below the top with everything inside it. Its totals lie close
to those of ``make synth`` but are not the same netlist. It also judges
the clock by the modules' estimates, which meet it, so its slack is not
the figure of the whole switch. The table gives the default build on
commit a4f0ede, 1,257,688 cells and 183,914 registers with 109 SRAM macros.
Copies counts the instances below the top, Macros the SRAM macros inside
them, and each macro counts as one cell. The last column gives the cells
of the same unit on commit 7c2b88f, before the delay lines moved to SRAM,
when the run gave 1,316,465 cells and 203,281 registers. ``make synth``
on commit 1bd007c, which differs only in how the cut-through egress and
permission select a line, gave 1,275,316 cells and 184,599 registers.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 15 10 20

   * - Unit
     - Copies
     - Cells
     - Registers
     - Macros
     - Cells at 7c2b88f
   * - ``gft_gate_engine``
     - 9
     - 221,163
     - 27,164
     - 9
     - 218,939
   * - ``gft_egr_sched``
     - 9
     - 189,835
     - 14,469
     - 0
     - 186,621
   * - ``gft_ing_writer``
     - 15
     - 102,635
     - 27,859
     - 0
     - 102,752
   * - Top level, outside the units
     - 1
     - 69,707
     - 78
     - 0
     - 75,413
   * - ``gft_frame_editor``
     - 15
     - 67,866
     - 11,209
     - 0
     - 68,155
   * - ``gft_egr_reader``
     - 15
     - 67,604
     - 17,487
     - 0
     - 67,622
   * - ``gft_fwd_pipe``
     - 1
     - 66,198
     - 9,308
     - 17
     - 59,282
   * - ``gft_frer``
     - 1
     - 66,137
     - 7,208
     - 22
     - 51,177
   * - ``gft_cell_mgr``
     - 1
     - 55,711
     - 4,735
     - 8
     - 54,513
   * - ``gft_regs``
     - 1
     - 50,850
     - 9,642
     - 0
     - 50,859
   * - ``gft_rmon``
     - 1
     - 49,801
     - 7,164
     - 2
     - 50,036
   * - ``gft_parser``
     - 15
     - 44,359
     - 10,021
     - 0
     - 43,262
   * - ``gft_queue_mgr``
     - 1
     - 27,457
     - 5,645
     - 18
     - 27,182
   * - ``gft_mms_tx``
     - 6
     - 25,608
     - 2,487
     - 0
     - 25,999
   * - ``gft_ts_fifo``
     - 16
     - 22,689
     - 6,400
     - 0
     - 22,247
   * - ``gft_ct_egress``
     - 8
     - 19,335
     - 4,176
     - 0
     - 19,241
   * - ``gft_mac_rx``
     - 8
     - 18,818
     - 3,338
     - 0
     - 17,540
   * - ``gft_mms_rx``
     - 6
     - 16,995
     - 3,630
     - 0
     - 16,809
   * - ``gft_mac_tx``
     - 8
     - 14,680
     - 3,300
     - 0
     - 14,415
   * - ``gft_psfp``
     - 1
     - 13,655
     - 2,026
     - 9
     - 13,664
   * - ``gft_pkt_mem``
     - 1
     - 12,747
     - 270
     - 8
     - 12,421
   * - ``gft_rmon_tap``
     - 30
     - 10,036
     - 2,203
     - 0
     - 10,088
   * - ``gft_timebase``
     - 1
     - 7,395
     - 848
     - 0
     - 7,596
   * - ``gft_gcl_commit``
     - 1
     - 5,383
     - 739
     - 0
     - 5,305
   * - ``gft_ct_frer``
     - 1
     - 3,603
     - 297
     - 0
     - 3,788
   * - ``gft_ct_delay``
     - 8
     - 3,126
     - 1,057
     - 16
     - 87,265
   * - ``gft_cpu_port``
     - 1
     - 2,197
     - 603
     - 0
     - 2,202
   * - ``gft_egr_share``
     - 6
     - 782
     - 216
     - 0
     - 763
   * - ``gft_fifo``
     - 8
     - 705
     - 144
     - 0
     - 695
   * - ``gft_apb_bridge``
     - 1
     - 611
     - 191
     - 0
     - 614
   * - All
     - 195
     - 1,257,688
     - 183,914
     - 109
     - 1,316,465

The large build on commit 9293e18, the same RTL as this release, gave
2,679,770 cells and 448,009 registers with 160 SRAM macros in ``make
synth-units CFG=GftCfgLarge SYNTH_THREADS=6`` (``make synth`` on the same
commit gave 2,680,166 cells). The ingress writers are the largest unit, at
601,449 cells for their 31 copies. Their queues of closing ends and of
decisions in frame order, which fixed the loss of a frame end behind a
runt, grow with the close bound and so with the port count, and added
about 90,000 cells to the default build (``make synth`` on commits 28be5ba
and 9293e18). The large build's writers were not measured before that
change, and the queues were not moved into RAM.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 15 10 20

   * - Unit
     - Copies
     - Cells
     - Registers
     - Macros
     - Share of cells
   * - ``gft_ing_writer``
     - 31
     - 601,449
     - 151,476
     - 0
     - 22.4%
   * - ``gft_gate_engine``
     - 17
     - 317,407
     - 42,474
     - 17
     - 11.8%
   * - ``gft_egr_sched``
     - 17
     - 311,162
     - 25,692
     - 0
     - 11.6%
   * - ``gft_egr_reader``
     - 31
     - 223,835
     - 60,881
     - 0
     - 8.4%
   * - ``gft_frame_editor``
     - 31
     - 161,718
     - 22,839
     - 0
     - 6.0%
   * - Top level, outside the units
     - 1
     - 128,903
     - 113
     - 0
     - 4.8%
   * - ``gft_frer``
     - 1
     - 103,395
     - 12,023
     - 23
     - 3.9%
   * - ``gft_rmon``
     - 1
     - 96,227
     - 13,489
     - 4
     - 3.6%
   * - ``gft_parser``
     - 31
     - 90,671
     - 20,942
     - 0
     - 3.4%
   * - ``gft_fwd_pipe``
     - 1
     - 84,689
     - 10,796
     - 17
     - 3.2%
   * - ``gft_regs``
     - 1
     - 78,762
     - 14,280
     - 0
     - 2.9%
   * - ``gft_cell_mgr``
     - 1
     - 73,737
     - 5,819
     - 8
     - 2.8%
   * - ``gft_mms_tx``
     - 14
     - 58,571
     - 5,827
     - 0
     - 2.2%
   * - ``gft_pkt_mem``
     - 1
     - 46,586
     - 530
     - 16
     - 1.7%
   * - ``gft_ts_fifo``
     - 32
     - 46,094
     - 12,800
     - 0
     - 1.7%
   * - ``gft_ct_egress``
     - 16
     - 41,924
     - 8,368
     - 0
     - 1.6%
   * - ``gft_mms_rx``
     - 14
     - 39,720
     - 8,428
     - 0
     - 1.5%
   * - ``gft_mac_rx``
     - 16
     - 35,436
     - 6,730
     - 0
     - 1.3%
   * - ``gft_queue_mgr``
     - 1
     - 29,220
     - 5,513
     - 34
     - 1.1%
   * - ``gft_mac_tx``
     - 16
     - 27,677
     - 6,452
     - 0
     - 1.0%
   * - ``gft_rmon_tap``
     - 62
     - 21,184
     - 4,641
     - 0
     - 0.8%
   * - ``gft_psfp``
     - 1
     - 13,888
     - 2,022
     - 9
     - 0.5%
   * - ``gft_ct_frer``
     - 1
     - 13,085
     - 571
     - 0
     - 0.5%
   * - Port slice, outside its units
     - 16
     - 9,342
     - 0
     - 0
     - 0.3%
   * - ``gft_timebase``
     - 1
     - 7,549
     - 848
     - 0
     - 0.3%
   * - ``gft_ct_delay``
     - 16
     - 6,266
     - 2,104
     - 32
     - 0.2%
   * - ``gft_gcl_commit``
     - 1
     - 5,208
     - 748
     - 0
     - 0.2%
   * - ``gft_cpu_port``
     - 1
     - 2,332
     - 643
     - 0
     - 0.1%
   * - ``gft_egr_share``
     - 14
     - 1,797
     - 481
     - 0
     - 0.1%
   * - ``gft_fifo``
     - 16
     - 1,324
     - 288
     - 0
     - 0.0%
   * - ``gft_apb_bridge``
     - 1
     - 612
     - 191
     - 0
     - 0.0%

The nine gate engines (one per port and the stream gate engine) are the
largest part. One engine holds 24,305 to 25,312 cells, of which its guard
band (``gft_gcl_guard``) holds 11,535 to 12,113, its two trackers 1,431 to
2,599 each and its two scanners about 2,300 each. Most of it is logic
around 32-bit times, with about 3,000 registers an engine. The port schedulers
(``gft_egr_sched`` with its shaper) hold about 25,000 cells each.

The eight cut-through delay lines (``gft_ct_delay``) held 87,265 cells and
21,712 registers on commit 7c2b88f, 6.6% of the cells. Each line then
wrote a 64-entry array of 60-bit words, whose 3,840 bits lie below the RAM
wrapper's limit of 4,096, so it was built of flops (2,665 registers and
about 10,800 cells a line). The lines now hold 3,126 cells and 1,057 registers
with 16 macros.

Each line is a RAM of two 64 x 32 two-port SRAM macros, which it places
itself whatever the wrapper's limit, with the 16-bit entry cycle dropped
from the row and the read data taken into a register. The table below
compares one line as measured by::

    make synth-one SYNTH_TOP=gft_ct_delay CFG=GftCfgDefault

The line does not depend on the build, and the large build gives the same
figures within five cells. The unit run keeps the entry cycle that the
switch leaves unused, so the first row is larger than a line inside the
switch. Each macro counts as one cell, and the area includes the macros
(52,621 um² each).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Line
     - Cells
     - Registers
     - Area (um²)
     - Slack (ns)
   * - Flop array, commit ee6d437
     - 16,608
     - 3,956
     - 315,471
     - 4.59
   * - Two SRAM macros, commit 53292dc
     - 404
     - 146
     - 114,727
     - 6.52

The latest path of the new line runs from the macro's read data to the
output register, which takes the read directly because a 64-row macro
needs about 5.2 ns from the clock to its data at the slow corner.

The largest flop stores left are buffers of a few entries that every
context or port keeps for itself. Each port's ingress writer holds three
beat entries of 256 bits (two for the CPU) and each egress reader a ring
of three such beats, 11,264 registers in the 15 writers and 11,520 in the
15 readers of the default build, which stage the words for the packet
memory's wheel. The frame
editors hold an eight-word data FIFO and a four-entry decision FIFO each,
the parsers a two-entry header FIFO, and the gate list and port registers
flop arrays of 1,530 (two) and 1,326 registers. Each is far shallower than
the smallest macro of 64 rows, which would take more area than its flops,
and a narrower beat needs another wheel, so none of them was changed.

Timing exceptions
-----------------

``syn/gft.sdc`` holds two exceptions, and the unit constraints hold none.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_clock_groups -asynchronous`` between ``clk`` and ``pclk``
     - The clocks are unrelated. The APB bridge passes each request and
       response through its synchronizers, so no path between the two
       clocks can be timed.
   * - ``set_false_path -from`` ``rst_n`` and ``presetn``
     - Both resets assert asynchronously. You must release them in step
       with their own clocks.

Place and route
---------------

The whole switch is far beyond 40,000 cells, so it is laid out unit by
unit. Each unit of ``rtl/gft.f`` is laid out on its own at the small build
(``GftCfgSmall``), which sets the size of every unit whose size depends on
the build, from one layout configuration (``syn/pnr/config.mk``) and one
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
can change with ``PNR_CORES``. To lay out several units one after another
and collect their summary lines in ``build/pnr/results.txt``, run::

    scripts/pnr_units.sh <module> <module> ...

The constraints follow ``syn/unit.sdc``. They add a virtual clock for a
unit without a clock port, the APB clock and its ports where a unit has
them, and a driving cell on every input.

=============================  =============================================
Setting                        Value
=============================  =============================================
Core clock ``clk``             12.5 ns, virtual for a unit without a clock
APB clock ``pclk``             20 ns, asynchronous to ``clk``, where present
Clock uncertainty              0.25 ns, for setup and hold
Core ports                     2.5 ns maximum and 0.5 ns minimum on every
                               input and output, ``rst_n`` included
APB ports                      8.0 ns maximum and 0.5 ns minimum against
                               ``pclk``, ``presetn`` included
Input drive and output load    ``sg13g2_buf_2`` and 0.01 pF
=============================  =============================================

The layout settings are few. The core is sized for 40% utilization and
placed at a density of 0.60, with three exceptions. A unit below 300 cells
gets a fixed core of 120 um, because the platform's power ring does not fit
a smaller one. A unit without SRAM macros whose pins do not fit on the
edges of such a core (counted at about 16 um² a cell) gets a square core
with 0.25 um of side for every pin, because the pin placer fits about 1.1
pins in every um of die edge. The cut-through delay line gets a core of
800 um by 300 um, because its two SRAM macros are 703 um wide. Timing repair keeps 0.2 ns of hold margin and 0.05 ns of setup
margin. Only the filler cells ``sg13g2_fill_1`` and ``sg13g2_fill_2`` are
used, because the decap cells break rule M1.b of the PDK.

The violation count is the router's own, after its last pass. KLayout's
DRC and LVS decks of the PDK were not run on these layouts.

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
makes the check in one step, and ``scripts/pnr_units.sh`` with
``PNR_EQUIV=1`` makes it in two.

The flow keeps every register of the synthesized netlist, with its cell and
its name, and adds buffers and the hold repair's delay cells around them.
The routed ``gft_ct_egress`` of commit ``e526f2a``, for example, holds the
same 550 registers as its synthesized netlist, 547 delay cells and 951
buffers, and 4,568 cells against 2,947. The second step pairs the registers
by name, so the delay cells in front of them do not matter to it. The
two-step check was introduced because a one-step check of an earlier
layout of ``gft_ct_egress`` paired none of the registers and gave no
answer, and one of an earlier ``gft_psfp_meter`` left 1,742 compare points
open after 1,800 s. On the layouts of commit ``e526f2a`` the one-step check
of both units passed as well, in under a minute for ``gft_ct_egress`` and
in about 4 minutes for ``gft_psfp_meter``.

Cells counts the standard cells of the routed unit, with its buffers and
clock tree but without fill and tap cells. DRC is the router's count of
violations. Equal in the last column means that the check exited with 0,
in one step unless the column says two. The first table gives the units
laid out earlier in this release, smallest first.

.. list-table::
   :header-rows: 1
   :widths: 34 14 8 8 12 12 12

   * - Command
     - Cells
     - Routed
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Routed netlist
   * - ``make pnr U=gft_buf_arb``
     - 42
     - yes
     - 0
     - 6.02 / 6.74
     - 0.55 / 0.21
     - Equal
   * - ``make pnr U=gft_rmon_tap``
     - 270
     - yes
     - 0
     - 6.26 / 8.30
     - 0.26 / 0.21
     - Equal
   * - ``make pnr U=gft_irq_ctrl``
     - 533
     - yes
     - 0
     - 7.73 / 8.92
     - 0.22 / 0.22
     - Equal
   * - ``make pnr U=gft_crc32``
     - 553
     - yes
     - 0
     - 1.32 / 4.77
     - 1.23 / 0.95
     - Equal
   * - ``make pnr U=gft_seq_divider``
     - 1,017
     - yes
     - 0
     - 4.77 / 7.67
     - 0.30 / 0.21
     - Equal
   * - ``make pnr U=gft_apb_bridge``
     - 1,114
     - yes
     - 0
     - 3.08 / 3.47
     - 0.27 / 0.20
     - Equal
   * - ``make pnr U=gft_tbl_port``
     - 1,848
     - yes
     - 0
     - 6.79 / 7.06
     - 0.40 / 0.21
     - Equal
   * - ``make pnr U=gft_tx_fcs``
     - 2,147
     - yes
     - 0
     - 2.77 / 6.84
     - 0.26 / 0.20
     - Equal
   * - ``make pnr U=gft_ts_fifo``
     - 2,468
     - yes
     - 0
     - 5.95 / 8.19
     - 0.27 / 0.20
     - Equal
   * - ``make pnr U=gft_mac_rx``
     - 3,136
     - yes
     - 0
     - 2.90 / 6.91
     - 0.23 / 0.20
     - Equal
   * - ``make pnr U=gft_parser``
     - 4,708
     - yes
     - 0
     - 4.22 / 7.47
     - 0.19 / 0.20
     - Equal
   * - ``make pnr U=gft_timebase``
     - 7,892
     - yes
     - 0
     - 1.95 / 6.45
     - 0.34 / 0.19
     - Equal
   * - ``make pnr U=gft_regs_port``
     - 11,716
     - yes
     - 0
     - 4.71 / 7.75
     - 0.25 / 0.19
     - Equal
   * - ``make pnr U=gft_regs_gcl``
     - 13,920
     - yes
     - 0
     - 6.06 / 6.75
     - 0.32 / 0.17
     - Equal

The second table gives the units laid out from the RTL of commit
``e46a9db``, smallest first.

.. list-table::
   :header-rows: 1
   :widths: 34 14 8 8 12 12 12

   * - Command
     - Cells
     - Routed
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Routed netlist
   * - ``make pnr U=gft_gcl_commit``
     - 6,954
     - yes
     - 0
     - 1.66 / 6.36
     - 0.26 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_mms_tx``
     - 8,052
     - yes
     - 0
     - 1.87 / 5.83
     - 0.27 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_frame_editor``
     - 8,634
     - yes
     - 0
     - 4.99 / 6.89
     - 0.24 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_ing_writer``
     - 10,131
     - yes
     - 0
     - 5.88 / 8.13
     - 0.24 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_cell_mgr``
     - 59,234, 8 macros
     - yes
     - 0
     - 0.61 / 5.00
     - 0.08 / 0.14
     - Equal, two steps

The third table gives the units whose RTL changed after their layouts above
and that were laid out again from the RTL of commit ``ee6d437``, smallest
first. Their earlier rows are removed. ``gft_pkt_mem`` was laid out with
wider macro halos (40 um instead of 20 um), set for that unit alone in
``syn/pnr/config.mk``, because with 20 um the macro placer reported about 88
wires too many between the macros and global routing failed with
congestion.

.. list-table::
   :header-rows: 1
   :widths: 34 14 8 8 12 12 12

   * - Command
     - Cells
     - Routed
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Routed netlist
   * - ``make pnr U=gft_hdr_arb``
     - 2,743
     - yes
     - 0
     - 3.24 / 5.58
     - 0.58 / 0.22
     - Equal, two steps
   * - ``make pnr U=gft_cpu_port``
     - 4,279
     - yes
     - 0
     - 5.67 / 7.03
     - 0.27 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_pkt_mem``
     - 7,010, 8 macros
     - yes
     - 0
     - 1.76 / 6.26
     - 0.02 / 0.17
     - Equal, two steps
   * - ``make pnr U=gft_queue_mgr``
     - 10,714, 8 macros
     - yes
     - 0
     - 2.18 / 5.34
     - 0.39 / 0.08
     - Equal, two steps
   * - ``make pnr U=gft_fdb``
     - 18,814, 5 macros
     - yes
     - 0
     - 2.11 / 6.61
     - 0.23 / 0.13
     - Equal, two steps
   * - ``make pnr U=gft_rmon``
     - 29,509, 2 macros
     - yes
     - 0
     - 3.75 / 7.33
     - 0.19 / 0.10
     - Equal, two steps
   * - ``make pnr U=gft_psfp``
     - 45,351
     - yes
     - 0
     - 2.78 / 5.40
     - 0.34 / 0.16
     - Equal, two steps
   * - ``make pnr U=gft_classifier``
     - 63,906
     - yes
     - 0
     - 3.61 / 7.24
     - 0.24 / 0.14
     - Equal, two steps

The fourth table gives the units laid out from the RTL of commit
``e526f2a``, smallest first, with their earlier rows removed. Every one
of them had changed since its last layout, except ``gft_vlan_table``, whose
RTL is unchanged but whose earlier layout has no recorded commit.
``gft_gcl_step``, ``gft_regs_table``, ``gft_egr_proj`` and
``gft_frer_records`` are laid out for the first time. ``gft_ct_delay``
now holds two 64 x 32 two-port SRAM macros, each 703 um wide, which do not
fit in the square core of 40% utilization (535 um), so
``syn/pnr/config.mk`` gives that unit a core of 800 um by 300 um. Two layouts ran at a time, with two threads each, while
the machine's load average was between 12 and 63, and each took 1 to 24
minutes.

.. list-table::
   :header-rows: 1
   :widths: 34 14 8 8 12 12 12

   * - Command
     - Cells
     - Routed
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Routed netlist
   * - ``make pnr U=gft_egr_share``
     - 484
     - yes
     - 0
     - 5.59 / 6.56
     - 0.27 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_ct_frer``
     - 980
     - yes
     - 0
     - 7.07 / 8.65
     - 0.31 / 0.21
     - Equal, two steps
   * - ``make pnr U=gft_ct_delay``
     - 1,095, 2 macros
     - yes
     - 0
     - 6.35 / 8.68
     - 0.19 / 0.21
     - Equal, two steps
   * - ``make pnr U=gft_egr_shaper``
     - 1,504
     - yes
     - 0
     - 1.89 / 6.55
     - 0.23 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_vlan_table``
     - 1,646, 2 macros
     - yes
     - 0
     - 2.86 / 8.49
     - 0.19 / 0.21
     - Equal, two steps
   * - ``make pnr U=gft_mms_frag``
     - 1,763
     - yes
     - 0
     - 3.45 / 5.67
     - 0.25 / 0.21
     - Equal, two steps
   * - ``make pnr U=gft_gcl_scan``
     - 3,049
     - yes
     - 0
     - 1.40 / 6.30
     - 0.27 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_mac_tx``
     - 3,935
     - yes
     - 0
     - 2.55 / 5.28
     - 0.22 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_mms_rx``
     - 4,074
     - yes
     - 0
     - 3.88 / 7.31
     - 0.26 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_regs_table``
     - 4,285
     - yes
     - 0
     - 6.25 / 6.84
     - 0.28 / 0.21
     - Equal, two steps
   * - ``make pnr U=gft_ct_egress``
     - 4,568
     - yes
     - 0
     - 4.89 / 7.01
     - 0.27 / 0.20
     - Equal, two steps and one step
   * - ``make pnr U=gft_gcl_tracker``
     - 5,627
     - yes
     - 0
     - 1.37 / 4.78
     - 0.23 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_gcl_step``
     - 5,892
     - yes
     - 0
     - 1.71 / 6.25
     - 0.28 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_egr_reader``
     - 6,172
     - yes
     - 0
     - 5.50 / 6.65
     - 0.28 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_frer_update``
     - 6,698
     - yes
     - 0
     - 1.13 / 4.71
     - 1.12 / 0.91
     - Equal, two steps
   * - ``make pnr U=gft_ct_permit``
     - 9,493
     - yes
     - 0
     - 1.31 / 5.72
     - 0.37 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_egr_proj``
     - 11,571
     - yes
     - 0
     - 1.41 / 5.17
     - 0.22 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_gcl_guard``
     - 13,427
     - yes
     - 0
     - 1.73 / 5.16
     - 0.23 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_egr_sched``
     - 17,601
     - yes
     - 0
     - 1.66 / 5.58
     - 0.25 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_frer_records``
     - 21,387
     - yes
     - 0
     - 1.93 / 5.08
     - 0.21 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_psfp_meter``
     - 33,386
     - yes
     - 0
     - 2.65 / 5.34
     - 0.18 / 0.18
     - Equal, two steps and one step
   * - ``make pnr U=gft_regs``
     - 35,370
     - yes
     - 0
     - 3.57 / 7.49
     - 0.49 / 0.18
     - Equal, two steps
   * - ``make pnr U=gft_gate_engine``
     - 35,634
     - yes
     - 0
     - 1.40 / 4.99
     - 0.24 / 0.18
     - Equal, two steps
   * - ``make pnr U=gft_frer``
     - 42,694, 21 macros
     - yes
     - 0
     - 1.41 / 4.93
     - 0.27 / 0.13
     - Equal, two steps
   * - ``make pnr U=gft_fwd_pipe``
     - 100,483, 7 macros
     - yes
     - 0
     - 1.04 / 5.15
     - 0.48 / 0.08
     - Equal, two steps

The fifth table gives the layouts made from the later commits named in
its second column, which change these units and are not part of the RTL
above. Each was laid out and proved in a copy of its own commit, in the
same way as the units above. ``gft_ing_order`` is split from the ingress
writer and ``gft_cell_refs`` from the cell manager, and ``gft_egr_sched``
holds ``gft_egr_proj``. Every net of these
layouts is routed.

.. list-table::
   :header-rows: 1
   :widths: 30 12 14 6 12 12 14

   * - Command
     - Commit
     - Cells
     - DRC
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Routed netlist
   * - ``make pnr U=gft_ing_order``
     - ``0fa6d6b``
     - 588
     - 0
     - 5.86 / 6.67
     - 0.23 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_mms_tx``
     - ``bffa35d``
     - 8,234
     - 0
     - 1.77 / 6.33
     - 0.24 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_egr_proj``
     - ``3b0d3a8``
     - 11,622
     - 0
     - 1.38 / 5.39
     - 0.22 / 0.20
     - Equal, two steps
   * - ``make pnr U=gft_ing_writer``
     - ``0fa6d6b``
     - 16,903
     - 0
     - 5.50 / 7.97
     - 0.27 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_egr_sched``
     - ``3b0d3a8``
     - 17,705
     - 0
     - 1.64 / 5.48
     - 0.21 / 0.18
     - Equal, two steps
   * - ``make pnr U=gft_cell_refs``
     - ``b868570``
     - 44,085
     - 0
     - 1.13 / 4.73
     - 0.42 / 0.19
     - Equal, two steps
   * - ``make pnr U=gft_cell_mgr``
     - ``b868570``
     - 57,331, 8 macros
     - 0
     - 0.75 / 5.23
     - 0.32 / 0.17
     - Equal, two steps

Every unit of ``rtl/gft.f`` (every module but the packages, the memory
and synchronizer wrappers, the port slice and the top) is thus laid out,
14 in the first table, 5 in the second, 8 in the third and 25 in the
fourth. Every layout meets all the criteria above, and every routed
netlist of the second, third and fourth tables was proved equal to its
RTL. The RTL of ``gft_cell_mgr``, ``gft_ing_writer`` and ``gft_mms_tx``
changed after their layouts in the second table, which therefore describe
earlier RTL, and the fifth table gives their layouts from later commits.
The hold slack of ``gft_pkt_mem`` at the slow corner is
0.016 ns. A one-step check of the routed ``gft_cell_mgr`` had given no
answer after 11 minutes when it was stopped, and the two-step check then
passed. Each layout of the first three tables took 2 to 20 minutes with two
threads on the shared machine, and up to 41 minutes (``gft_rmon``) while
the machine's load average was near 100.

Three units exceed 40,000 cells in the synthesis of ``make pnr`` at the
small build: ``gft_fwd_pipe`` (69,843 cells on commit ``e526f2a``),
``gft_classifier`` (45,695) and ``gft_cell_mgr`` (42,967). ``gft_fwd_pipe``
is laid out whole and as its submodules ``gft_hdr_arb``,
``gft_vlan_table``, ``gft_fdb``, ``gft_classifier`` and ``gft_ct_permit``,
each on its own. The RTL of ``gft_hdr_arb``, ``gft_fdb`` and
``gft_classifier`` has not changed since their layouts of the third table.
The whole layout of commit ``e526f2a`` (100,483 cells and 7 macros after
routing) meets every criterion, with a hold slack of 0.08 ns at the fast
corner. Its hold repair after the clock tree found 13,830 endpoints short
of the margin and stopped at its buffer limit after inserting 16,609
buffers, and the repair after global routing then found 592 and inserted
354 buffers. An earlier whole layout, from commit ``e46a9db`` (95,405
cells), had missed hold by 0.10 ns (slow) and 0.13 ns (fast) after its
repair had stopped at the same limit, on a path from a command register of
the VLAN table's port (``u_vlan.u_tbl_port.cmd[0]``) into the table's SRAM
macro. Why the new layout meets hold was not analysed, and with 0.08 ns to
spare a later change of the pipeline can miss again.

``gft_classifier`` and ``gft_cell_mgr`` are laid out whole, because the
small build is already the smallest and most of their logic lies outside
their submodules. Both meet every criterion.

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
power-up state. To prove another netlist of
the unit, such as a routed one, add ``NETLIST=<file>`` and, where the
synthesis that made it kept its inner stages, ``HINTS=<folder>``. Only a
proof counts as a pass. A difference, or no answer within the run's budget
of 30 minutes, fails. ``make equiv-units CFG=<build>`` proves the units
of ``EQ_UNITS`` in turn and fails if any one fails.

To show that the check can fail, ``make equiv-fault U=<unit>`` turns one
NAND2 of a copy of the unit's netlist into a NOR2 and passes only when the
copy is found different. This is a deliberate test fault, made in
``build/eq_fault`` and never in the design. On ``gft_irq_ctrl`` the copy was
found different.

The table gives the results on the default build, from ``make
equiv-units CFG=GftCfgDefault``, run once with its own list and once with
``EQ_UNITS`` set to the remaining units. Units with unknown values in the
RTL, such as an explicit ``'x`` or a read past the end of an array, are
proved with those values taken as free, and the table says so. The SRAM
macros are compared at their pins, and the Macros column counts them.
Units that hold ``pclk`` as well as ``clk`` are proved with the check of
clock and reset pulses turned off, so their crossings are not judged.

====================  ============  ======  =============================
Unit                  Result        Macros  Notes
====================  ============  ======  =============================
``gft_irq_ctrl``      Proved equal  0       -
``gft_apb_bridge``    Proved equal  0       two clocks, pulses not judged
``gft_crc32``         Proved equal  0       -
``gft_mac_rx``        Proved equal  0       unknowns free
``gft_tx_fcs``        Proved equal  0       unknowns free
``gft_mac_tx``        Proved equal  0       unknowns free
``gft_ts_fifo``       Proved equal  0       -
``gft_timebase``      Proved equal  0       unknowns free
``gft_seq_divider``   Proved equal  0       -
``gft_gcl_scan``      Proved equal  0       -
``gft_gcl_tracker``   Proved equal  0       -
``gft_gcl_guard``     Proved equal  0       unknowns free
``gft_gcl_commit``    Proved equal  0       unknowns free
``gft_cell_mgr``      Proved equal  8       unknowns free
``gft_queue_mgr``     Proved equal  18      unknowns free
``gft_regs_port``     Proved equal  0       unknowns free
``gft_regs_gcl``      Proved equal  0       unknowns free
``gft_rmon``          Proved equal  2       -
``gft_gate_engine``   Proved equal  1       unknowns free
``gft_parser``        Proved equal  0       -
``gft_mms_rx``        Proved equal  0       -
``gft_cpu_port``      Proved equal  0       unknowns free
``gft_hdr_arb``       Proved equal  0       -
``gft_fdb``           Proved equal  5       unknowns free
``gft_vlan_table``    Proved equal  2       unknowns free
``gft_classifier``    Proved equal  10      unknowns free
``gft_fwd_pipe``      Proved equal  17      unknowns free
``gft_psfp``          Proved equal  9       unknowns free
``gft_frer_update``   Proved equal  0       unknowns free
``gft_frer``          Proved equal  22      unknowns free
``gft_buf_arb``       Proved equal  0       -
``gft_ing_writer``    Proved equal  0       unknowns free
``gft_pkt_mem``       Proved equal  8       unknowns free
``gft_egr_reader``    Proved equal  0       unknowns free
``gft_egr_shaper``    Proved equal  0       -
``gft_egr_sched``     Proved equal  0       unknowns free
``gft_frame_editor``  Proved equal  0       unknowns free
``gft_mms_tx``        Proved equal  0       unknowns free
``gft_rmon_tap``      Proved equal  0       -
``gft_regs``          Proved equal  0       unknowns free
``gft_ct_permit``     Proved equal  0       -
``gft_ct_delay``      Proved equal  2       -
``gft_ct_egress``     Proved equal  0       unknowns free
``gft_ct_frer``       Proved equal  0       -
====================  ============  ======  =============================

The row of ``gft_ct_delay`` is from ``make equiv U=gft_ct_delay
CFG=GftCfgDefault`` on commit 9237a4d, with the line in two SRAM macros.

On the large build, ``make equiv-units CFG=GftCfgLarge`` with
``EQ_BUDGET_S=900`` proved ``gft_timebase``, ``gft_gcl_tracker``,
``gft_gcl_guard``, ``gft_gcl_commit``, ``gft_queue_mgr``, ``gft_regs_gcl``
and ``gft_regs_port`` equal. ``gft_cell_mgr`` gave no answer within the 900 s
budget, which counts as a failure. The run was stopped before the
last unit of its list (``gft_gate_engine``) had been proved. The small build was not run.

``gft_cell_mgr`` on the large build was then given three times the budget
(``make equiv U=gft_cell_mgr CFG=GftCfgLarge EQ_BUDGET_S=2700``, three
threads), and again gave no answer, with 6,282 compare points still open.
On the RTL of commit ``e46a9db`` the same check (``make equiv
U=gft_cell_mgr CFG=GftCfgLarge EQ_BUDGET_S=5400 EQ_THREADS=2``) proved the
unit equal in 318 s, with its 70,777 cells and its 8 macros compared at
their pins. Between the two runs the wrapper that places the SRAM macros
was changed. Which change let the check end was not analysed. On the RTL
of commit ``e526f2a``, ``make equiv U=gft_cell_mgr CFG=GftCfgLarge
EQ_BUDGET_S=4500 EQ_THREADS=2`` proved the unit equal in about 16.5
minutes (69,439 cells, 5,872 of them registers, and 8 macros compared at
their pins), while the machine's load average was near 60. The same
check, run in a copy of commit ``b868570``, which moves the reference
counts into a unit of their own (``gft_cell_refs``), proved the unit
equal in about 8.5 minutes, with the same cell count.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls CFG=GftCfgDefault`` runs the top-level test ``acceptance`` on the
netlist of ``make synth CFG=GftCfgDefault`` in the simulator. The netlist
runs with the PDK's standard cell models, with their timing paths off, and
with simulation models of the SRAM macros in ``dv/gls``. Every register and
every macro starts unknown. A wrapper in ``dv/gls`` takes the place of the
RTL top in the testbench, so the test, its stimulus and its checks against
the reference model are those of ``make top TEST=acceptance``. Set
``GLS_TEST`` to run another test and ``GLS_NETLIST`` for another netlist.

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
``m_tdata`` and ``prdata``) are not judged.

The run passes when the simulator exits with 0, the test reports no failed
check and the wrapper reports no unknown control output.

The simulator keeps a netlist of this size at a usable pace only while the
C code that it links imports neither ``dlopen`` nor ``dlsym``. A library
that does is taken to reach every signal, so the simulator falls back to a
far slower mode and replays the run from its start. The gate-level script
prints the simulator's note when that happens. The reference model used to
load the CRC-32 of zlib in this way, which is why the first run of ``make
gls`` had not finished after 100 minutes. The model now computes the CRC-32
itself.

To start the netlist from both resets held low at time zero, with no
falling edge, run the top-level test ``reset_power_on`` on it::

    make gls CFG=GftCfgDefault GLS_TEST=reset_power_on

The testbench then starts ``rst_n`` and ``presetn`` at 0 and checks that
neither falls. The wrapper takes a reset from the clock edges seen while
it is low as well as from its falling edge, so it judges the outputs from
the fourth edge after the release in this test too.

On commit ``e526f2a``, ``make synth CFG=GftCfgDefault`` wrote a netlist of
1,343,613 cells, 203,790 of them registers, and ``make gls`` was run on it
with seed 1, once with each test. Each run ended with the script's pass
line, ``acceptance`` after about 4 minutes and ``reset_power_on`` after
about 2.5 minutes on the shared machine.

=====================================  ===================================
Check                                  Result
=====================================  ===================================
``acceptance`` on the netlist          266 checks passed, none failed,
                                       ended at cycle 18,104
Core control outputs                   18,090 clock edges judged, none
                                       unknown
APB control outputs                    11,305 clock edges judged, none
                                       unknown
``reset_power_on`` on the netlist      71 checks passed, none failed,
                                       ended at cycle 6,012
Core control outputs                   5,998 clock edges judged, none
                                       unknown
APB control outputs                    3,748 clock edges judged, none
                                       unknown
=====================================  ===================================

Earlier runs of ``acceptance`` in this release, on the netlists of commit
``e46a9db`` and of an earlier design, also passed with 266 checks. Run
without settings, ``make gls`` takes the default build, seed 1 and the
test ``acceptance``, and reads ``build/syn/gft_switch.GftCfgDefault.v``,
which only ``make synth`` of the same working copy writes. It fails at once
when that file is missing.

The large build was run the same way on commit ``e526f2a``. ``make synth
CFG=GftCfgLarge SYNTH_THREADS=3`` wrote a netlist of 2,680,166 cells,
448,564 of them registers, in about 39 minutes while the machine's load
average was near 60, and ``make gls CFG=GftCfgLarge`` then ran both tests
with seed 1. The simulator held about 4.2 GB while running ``acceptance``,
which took about 9 minutes, and ``reset_power_on`` took about 4 minutes.

=====================================  ===================================
Check on the large build               Result
=====================================  ===================================
``acceptance`` on the netlist          290 checks passed, none failed,
                                       ended at cycle 19,370
Core control outputs                   19,356 clock edges judged, none
                                       unknown
APB control outputs                    12,097 clock edges judged, none
                                       unknown
``reset_power_on`` on the netlist      95 checks passed, none failed,
                                       ended at cycle 6,156
Core control outputs                   6,142 clock edges judged, none
                                       unknown
APB control outputs                    3,838 clock edges judged, none
                                       unknown
=====================================  ===================================

The small build's netlist was not simulated.

Pipeline changes made for timing
--------------------------------

The following changes were made to meet the clock. Each keeps the unit's
function, and the ones listed here move an event at a unit boundary.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Path that missed
     - Change at the boundary
   * - ``gft_queue_mgr``
     - Shared-pool running sum over every destination copy, from the
       switch settings to the pool level (4.6 ns short in the default
       build and 6.8 ns in the large build).
     - Admission takes two stages. ``enq_rsp``, ``ref_add``, refusal drop
       events and the new head appear three cycles after the cycle in which
       ``enq_ready`` is high, one cycle later than before. A request whose
       class and destination mask meet those of the request taken in the
       cycle before waits one cycle. The admission settings of ``sw_cfg``
       (queue limit, class reserve, shared limit and maximum residence) take
       effect one cycle after they change. The class reserve and the shared
       pool have since moved to the cell manager, so the running sum is
       gone and only the queue limit and soft reset are checked here.
   * - ``gft_cell_mgr``
     - Class charges (added with the admission rework).
     - The class and pool flags are registered from the class counts, so a
       request that touches the class counts waits out the cycle after a
       class grant. Cells that return to the free list in the two cycles
       before a request may still count as held when it is judged.
   * - ``gft_mac_rx``
     - Port word to the receive CRC (2.06 ns short in ``make synth
       CFG=GftCfgDefault``, with the port inputs given 5 ns).
     - None at the ports. The word is registered before it is folded into
       the CRC, and the check at the frame's end folds in the last word
       itself.
   * - ``gft_crc32``
     - Port word to the receive CRC (0.59 ns short in an early whole-switch run,
       with the port inputs given 5 ns).
     - None. ``keep`` must be contiguous from lane 0, as on every word
       stream.
   * - ``gft_ing_writer``
     - Cell manager release arbiter through ``drop_ev_valid`` to the port
       counters (2.3 ns short in an early whole-switch run).
     - ``drop_ev_valid`` and ``drop_ev`` are registered and appear one cycle
       after the frame's release.
   * - ``gft_rmon``
     - Drop events to the drop counters and ``drop_seen`` (1.0 ns short in
       the whole-switch run once the writer's event was registered).
     - None.
   * - ``gft_seq_divider``
     - The 33-bit trial subtract of every quotient bit (3.2 ns short in the
       whole-switch run, where synthesis builds it as a ripple).
     - The subtract is split into two halves on alternate cycles, so a
       64-bit division takes 128 cycles after ``start`` instead of 64.
   * - ``gft_timebase``
     - Load time conversion, the step's magnitude into the divider, and the
       signed split of the step into ``pps`` (2.6 to 3.7 ns short).
     - The load time and the step difference are worked out 16 bits per
       cycle and the signed split is registered when the divider is done.
       ``step.pending`` rises five cycles after a step request (nine after a
       load request) instead of one, and the earliest apply comes 136 cycles
       after a step request and 140 after a load request instead of 66 and
       67. A step therefore stays pending about 160 cycles (2 us) when the
       engines must divide. The specification sets no limit on it.
   * - ``gft_gcl_commit``
     - Conversion of the base to nanoseconds and the dividend of a passed
       base (4.2 ns short).
     - The base is converted in four cycles, one 16-bit column sum each, and
       the dividend is registered. The resolution (the time from which a
       passed base is advanced) moves from two to five cycles after the
       request. A passed base is handed to its engine about 137 cycles after
       the request instead of 69, which still leaves more than 500 ns before
       S0. Because one resolver serves every engine, commits queued for
       several engines at once are resolved one after another at this pace.
   * - ``gft_gate_engine``
     - Placing the stepped cycle (distance to the anchor, compares, cycle
       bounds, 3.5 to 4.1 ns short) and the end of entry 0 of a pending list
       (3.1 ns short).
     - Each 64-bit sum of the step placement runs one 16-bit chunk per
       cycle, and the 32-bit cycle start and the start before it take two
       chunks. ``step_ready`` rises 7 cycles later than before when the
       stepped time lies within a cycle of the anchor, and 9 cycles plus
       the divider's 64 extra cycles later when it needs a division. Entry 0
       of a pending list is ready one cycle later.
   * - ``gft_frer``
     - Row bypass compare into the recovery update (3.6 to 4.4 ns short).
     - None. The bypass select is registered a cycle ahead.
   * - ``gft_psfp_meter``
     - Microsecond time through the elapsed time into the 12 x 32-bit fill
       product of the header colour (1.65 ns short in the whole-switch
       run), and the 46-bit fill, limit and charge of the write-back, whose
       result passed on to the next operation of the same row.
     - None at the ports of ``gft_psfp``, whose answer still comes
       ``PsfpLatency`` (4) cycles after the request, also for requests in
       consecutive cycles. The write-back takes five stages instead of four,
       and every sum is split at bit 16 so that no carry crosses more than
       32 bits in a cycle. A charge is seen by headers from the fourth cycle
       after it is taken instead of the third, and a row write still from
       the third. A charge or refresh step waits while an operation on the
       same row is in the pipeline, at most four cycles, so no level is
       passed between stages.
