Greenfield-TSN interface specification
======================================

Greenfield-TSN (``gft_switch``) is an N-port 1 Gb/s time-sensitive Ethernet
switch with one CPU port. This document describes what you see at its ports
and registers. The types and constants it names are those of the package
``gft_pkg``, and N is the build's port count (``CFG.num_ports``).

Registers
---------

The switch is configured over APB. The address space is 16 bits of byte
address, and every register is 32 bits wide at a word-aligned address.
Registers live in the core clock domain and keep their values through a
``presetn`` alone. Bits that a table does not list are reserved: they read
as zero and writes to them are ignored.

Access codes
~~~~~~~~~~~~

======  ======================================================================
Code    Meaning
======  ======================================================================
RW      Read and write. A write updates only the bytes enabled by ``pstrb``.
RO      Read only. A write ends with PSLVERR and changes nothing.
W1C     Each bit written as one is cleared. Bytes not enabled are unchanged.
WO      A write starts an action. A read returns zero without an error.
RC      A read has a side effect (a pop or a latch), named in the table.
======  ======================================================================

A write that starts an action (the registers marked WO, and ``TBL_CMD``,
``TB_INCR_NS`` and ``GCL_WRITE``) must enable all four bytes. Such a write
with any ``pstrb`` bit low ends with PSLVERR and starts nothing.

Errors
~~~~~~

An access ends with PSLVERR, does not change any state and reads zero data
in each of the following cases:

* the address is not in the tables below (this includes ports above N,
  gate engines above N and the CPU port's MAC registers),
* ``paddr[1:0]`` is not zero,
* a write to an RO register,
* a write to ``TBL_CMD`` or a ``TBL_DATA`` word while ``TBL_STATUS.BUSY`` is
  set,
* a ``TBL_CMD`` write with a table select or an operation that the table
  does not support (see Table commands),
* a write whose field value the table marks as an error,
* any access while either half of the APB bridge is held in reset (see
  Resets).

An access can be held with ``pready`` low while it crosses into the core
and back. No access is held longer than 64 ``pclk`` cycles plus 64 ``clk``
cycles.

Address map
~~~~~~~~~~~

=================  ==============================================  =========
Range              Block                                           Stride
=================  ==============================================  =========
0x0000 to 0x003F   Identification and build                        none
0x0040 to 0x007F   Switch configuration                            none
0x0080 to 0x00BF   Time base                                       none
0x00C0 to 0x00FF   Interrupts                                      none
0x0100 to 0x013F   Table commands                                  none
0x0200 to 0x021F   Gate control list entry window                  none
0x0400 + 0x40 e    Gate engine e, e = 0 to N (N is the stream      0x40
                   gate engine)
0x1000 + 0x200 p   Port p, p = 0 to N (N is the CPU port)          0x200
=================  ==============================================  =========

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

The build registers read constants of the build. The reset values are given
for the default build, and the table after this one lists the corner
builds.

======  =============  ======  ==========  ===========================================
Offset  Name           Access  Reset       Fields
======  =============  ======  ==========  ===========================================
0x0000  ID             RO      0x47465453  31:0 identifier ("GFTS")
0x0004  VERSION        RO      0x00000100  15:8 major (1), 7:0 minor (0)
0x0008  BUILD0         RO      0x00200808  4:0 ports, 11:8 classes, 22:16 FRER history
0x000C  BUILD1         RO      0x00800100  10:0 GCL depth, 24:16 streams
0x0010  BUILD2         RO      0x0400003F  15:0 merge-capable port mask, 26:16 cells
0x0014  BUILD3         RO      0x10041000  12:0 FDB entries, 19:16 FDB ways,
                                           28:24 masked stream rules
0x0018  SCRATCH        RW      0x00000000  31:0 free for software
======  =============  ======  ==========  ===========================================

=========  ============  ============  ============  ============
Build      BUILD0        BUILD1        BUILD2        BUILD3
=========  ============  ============  ============  ============
Small      0x00020203    0x00100008    0x04000001    0x10041000
Default    0x00200808    0x00800100    0x0400003F    0x10041000
Large      0x00400410    0x01000400    0x04003FFF    0x10041000
=========  ============  ============  ============  ============

Switch configuration
~~~~~~~~~~~~~~~~~~~~

These registers hold ``gft_sw_cfg_t``. The section Buffer admission and
the section Forwarding give the meaning of each field.

======  ==============  ======  ==========  ==================================================
Offset  Name            Access  Reset       Fields
======  ==============  ======  ==========  ==================================================
0x0040  SW_TICK         RW      0x00000050  15:0 TICK_DIV, clock cycles per tick (0 and 1
                                            give a tick every cycle); 31:16 AGE_PERIOD,
                                            ticks per aged FDB bucket (0 stops aging)
0x0044  SW_RESIDENCE    RW      0x00000000  15:0 MAX_RESIDENCE in ticks (0 for no limit)
0x0048  SW_CELLS        RW      see below   10:0 CLASS_RESERVE, cells reserved per class
                                            (reset 32); 26:16 SHARED_LIMIT, cells of the
                                            shared pool (reset: cells less 32 per class)
0x004C  SW_QUEUE        RW      0x00000040  7:0 QUEUE_LIMIT, frames per class queue
                                            (values above 64 act as 64)
0x0050  SW_FWD          RW      see below   7:0 CT_MASK, cut-through classes; 15:8 CT_DELAY,
                                            delay line length in cycles (reset: the build's
                                            ``ct_delay``); 16 LEARN_EN (reset 1)
0x0060  SW_FREE_CELLS   RO      0x00000400  10:0 free cells
0x0064  SW_LEARN_DROPS  RO      0x00000000  31:0 learning requests dropped, wraps
======  ==============  ======  ==========  ==================================================

=========  ============  ============
Build      SW_CELLS      SW_FWD
=========  ============  ============
Small      0x03C00020    0x00012800
Default    0x03000020    0x00013000
Large      0x03800020    0x00014000
=========  ============  ============

Time base
~~~~~~~~~

These registers drive ``gft_tb_ctl_t``. The rate increment is a fixed-point
number of nanoseconds per clock cycle with 8 integer and 32 fraction bits.
Its reset value is 12.5 ns. The fraction is held until ``TB_INCR_NS`` is
written, and the whole increment then changes in one cycle.

======  ==============  ======  ==========  ==================================================
Offset  Name            Access  Reset       Fields
======  ==============  ======  ==========  ==================================================
0x0080  TB_INCR_FRAC    RW      0x80000000  31:0 fraction of the increment
0x0084  TB_INCR_NS      RW      0x0000000C  7:0 whole ns of the increment; a write applies
                                            the pair
0x0088  TB_STEP_LO      RW      0x00000000  31:0 step, bits 31:0
0x008C  TB_STEP_HI      RW      0x00000000  31:0 step, bits 63:32 (signed ns)
0x0090  TB_LOAD_SEC_LO  RW      0x00000000  31:0 load seconds, bits 31:0
0x0094  TB_LOAD_SEC_HI  RW      0x00000000  15:0 load seconds, bits 47:32
0x0098  TB_LOAD_NS      RW      0x00000000  29:0 load nanoseconds; a value of 10^9 or more
                                            is an error
0x009C  TB_SLEW         RW      0x00000000  31:0 slew in signed ns; a read returns the
                                            slew still to be applied
0x00A0  TB_CTRL         WO      0x00000000  0 STEP, 1 LOAD, 2 SLEW; more than one bit set
                                            is an error, and so is STEP or LOAD while
                                            TB_STATUS.STEP_BUSY is set
0x00A4  TB_STATUS       RO      0x00000000  0 STEP_BUSY, 1 SLEW_BUSY
0x00A8  TB_TIME_NS      RC      0x00000000  29:0 nanoseconds of the time now; the read
                                            latches the seconds
0x00AC  TB_TIME_SEC_LO  RO      0x00000000  31:0 latched seconds, bits 31:0
0x00B0  TB_TIME_SEC_HI  RO      0x00000000  15:0 latched seconds, bits 47:32
======  ==============  ======  ==========  ==================================================

Interrupts
~~~~~~~~~~

``irq`` is high while any status bit and its enable bit are both set. Every
enable resets to zero.

======  ===============  ======  ==========  =================================================
Offset  Name             Access  Reset       Fields
======  ===============  ======  ==========  =================================================
0x00C0  IRQ_STATUS       W1C     0x00000000  0 TBL_DONE, a table command finished;
                                             1 STEP_DONE, a step or load was applied
0x00C4  IRQ_ENABLE       RW      0x00000000  as IRQ_STATUS
0x00C8  IRQ_SWAP         W1C     0x00000000  bit e: gate engine e swapped its lists
0x00CC  IRQ_SWAP_ENABLE  RW      0x00000000  as IRQ_SWAP
0x00D0  IRQ_TS           RO      0x00000000  bit p: port p receive timestamp FIFO not empty;
                                             bit 16 + p: transmit FIFO not empty
0x00D4  IRQ_TS_ENABLE    RW      0x00000000  as IRQ_TS
0x00D8  IRQ_DROP         W1C     0x00000000  bit p: port p counted a drop (p = 0 to N)
0x00DC  IRQ_DROP_ENABLE  RW      0x00000000  as IRQ_DROP
======  ===============  ======  ==========  =================================================

The bits of ``IRQ_TS`` follow the FIFOs and are cleared by popping them. A
status bit that is set again in the cycle of its W1C write stays set.

Table commands
~~~~~~~~~~~~~~

The FDB, the VLAN table, the stream table, the stream filter and FRER are
reached through one command interface. You write the data words, then
``TBL_CMD``. ``BUSY`` is set by that write and cleared when the table has
answered. ``ERR`` then holds the table's error flag, and after a
``TblRead`` the data words hold the answer. Other operations leave the data
words as written. ``IRQ_STATUS.TBL_DONE`` is set when ``BUSY`` clears. The
192-bit ``data`` of ``gft_tbl_req_t`` is ``TBL_DATA0`` (bits 31:0) up to
``TBL_DATA5`` (bits 191:160).

======  ==========  ======  ==========  ====================================================
Offset  Name        Access  Reset       Fields
======  ==========  ======  ==========  ====================================================
0x0100  TBL_CMD     RW      0x00000000  2:0 OP (``gft_tbl_op_e``), 6:4 TABLE, 31:16 INDEX;
                                        a write starts the command
0x0104  TBL_STATUS  RO      0x00000001  0 BUSY, 1 ERR
0x0110  TBL_DATA0   RW      0x00000000  31:0 data bits 31:0
0x0114  TBL_DATA1   RW      0x00000000  31:0 data bits 63:32
0x0118  TBL_DATA2   RW      0x00000000  31:0 data bits 95:64
0x011C  TBL_DATA3   RW      0x00000000  31:0 data bits 127:96
0x0120  TBL_DATA4   RW      0x00000000  31:0 data bits 159:128
0x0124  TBL_DATA5   RW      0x00000000  31:0 data bits 191:160
======  ==========  ======  ==========  ====================================================

``TBL_STATUS`` resets with ``BUSY`` set because every table is cleared after
``rst_n`` (see Resets). The operation codes are those of ``gft_tbl_op_e``:
``TblRead`` 0, ``TblWrite`` 1, ``TblAdd`` 2, ``TblDelete`` 3, ``TblFlush`` 4.
A table select or operation not marked in the table below ends with
PSLVERR. The formats of each table are given in the chapter Unit interfaces
under Table command formats. An index beyond the table's size is accepted
by the register block and answered by the table with ``ERR``.

=====  =============  ====  =====  ====  ======  =====
TABLE  Table          Read  Write  Add   Delete  Flush
=====  =============  ====  =====  ====  ======  =====
0      FDB            yes   no     yes   yes     yes
1      VLAN           yes   yes    no    no      no
2      Stream         yes   yes    yes   yes     no
3      Stream filter  yes   yes    no    no      no
4      FRER           yes   yes    no    no      no
=====  =============  ====  =====  ====  ======  =====

A MAC address in a table is the 48-bit number whose most significant byte
is the first byte on the wire (01-80-C2-00-00-0E is 0x0180C200000E).

Gate control list entry window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Admin entries are written through a window. Select the engine and the
entry, set the gate bits and the interval, and write the operation to
``GCL_WRITE``. The access completes when the engine has stored the entry,
and ``GCL_INDEX`` then advances by one, wrapping from the last entry to 0.
Admin entries cannot be read back. Gate bit c of a port engine is the gate
of class c, and gate bit g of the stream gate engine is stream gate g.

======  ============  ======  ==========  ===================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ===================================================
0x0200  GCL_SEL       RW      0x00000000  4:0 engine (0 to N-1 port, N stream gates); a
                                          value above N is an error
0x0204  GCL_INDEX     RW      0x00000000  9:0 entry; a value at or above the GCL depth is
                                          an error
0x0208  GCL_GATES     RW      0x00000000  15:0 gate bits, 1 is open
0x020C  GCL_INTERVAL  RW      0x00000000  31:0 interval in ns
0x0210  GCL_WRITE     RW      0x00000000  1:0 operation: 0 SET, 1 SET_AND_HOLD,
                                          2 SET_AND_RELEASE (3 is an error); a write
                                          stores the entry
======  ============  ======  ==========  ===================================================

A ``GCL_WRITE`` to an engine whose ``GCL_STATUS.PENDING`` is set ends with
PSLVERR and stores nothing, because that engine's admin bank is about to
become operational.

Gate engines
~~~~~~~~~~~~

Each gate engine e has a block at 0x0400 + 0x40 e. The section Gate control
lists gives the meaning of each field.

======  ===============  ======  ==========  ================================================
Offset  Name             Access  Reset       Fields
======  ===============  ======  ==========  ================================================
0x00    GCL_LEN          RW      0x00000000  10:0 admin list length in entries
0x04    GCL_BASE_SEC_LO  RW      0x00000000  31:0 base time seconds, bits 31:0
0x08    GCL_BASE_SEC_HI  RW      0x00000000  15:0 base time seconds, bits 47:32
0x0C    GCL_BASE_NS      RW      0x00000000  29:0 base time ns; 10^9 or more is an error
0x10    GCL_CYCLE        RW      0x00000000  31:0 cycle time in ns
0x14    GCL_EXT          RW      0x00000000  31:0 cycle extension in ns
0x18    GCL_COMMIT       WO      0x00000000  0 commit the admin list
0x1C    GCL_STATUS       RO      0x00000000  0 PENDING, 1 SWAPPED, 2 ACTIVE (a list is
                                             operational)
0x20    GCL_SWAP_SEC_LO  RO      0x00000000  31:0 swap time seconds, bits 31:0
0x24    GCL_SWAP_SEC_HI  RO      0x00000000  15:0 swap time seconds, bits 47:32
0x28    GCL_SWAP_NS      RO      0x00000000  29:0 swap time ns
0x2C    GCL_GATE_STATE   RO      0x0000FFFF  15:0 gate states now, 16 hold
======  ===============  ======  ==========  ================================================

A ``GCL_COMMIT`` write with bit 0 set ends with PSLVERR and commits nothing
when ``PENDING`` is set, when ``GCL_LEN`` is 0 or above the GCL depth, or
when ``GCL_CYCLE`` is 0. A commit sets ``PENDING`` and clears ``SWAPPED``.
The swap clears ``PENDING``, sets ``SWAPPED`` and ``ACTIVE``, stores the
swap time and sets bit e of ``IRQ_SWAP``.

Ports
~~~~~

Port p has a block at 0x1000 + 0x200 p. The CPU port (p = N) has the
registers of ``gft_port_cfg_t`` that apply to it and its counters. Its
``PORT_LATENCY``, ``PORT_PREEMPT`` and timestamp registers are unmapped.

======  ===============  ======  ==========  ================================================
Offset  Name             Access  Reset       Fields
======  ===============  ======  ==========  ================================================
0x000   PORT_CTRL        RW      0x00000000  0 ENABLE, 1 SOFT_RESET, 2 INGRESS_FILTER
0x004   PORT_STATUS      RO      see text    0 IN_RESET, 1 MERGE_CAPABLE
0x008   PORT_VLAN        RW      0x00000001  11:0 PVID, 14:12 DEFAULT_PCP
0x00C   PORT_PCP_MAP     RW      see text    3i+2:3i class of PCP i, i = 0 to 7
0x010   PORT_LATENCY     RW      0x00000000  15:0 RX_LATENCY_NS, 31:16 TX_LATENCY_NS
0x014   PORT_PREEMPT     RW      0x000000FF  7:0 EXPRESS_MASK, 8 PREEMPT_EN,
                                             10:9 MIN_FRAG (64, 128, 192, 256 bytes);
                                             PREEMPT_EN set on a port that is not merge
                                             capable is an error
0x018   PORT_CELL_LIMIT  RW      0x00000400  10:0 cells the port may hold as ingress
0x01C   PORT_CELLS_USED  RO      0x00000000  10:0 cells held now
0x020   TS_RX_POP        RC      0x00000000  31 VALID, 30 OVERFLOW, 19:16 messageType,
                                             15:0 sequenceId; the read pops the receive
                                             FIFO
0x024   TS_RX_SEC_LO     RO      0x00000000  31:0 seconds of the popped entry, bits 31:0
0x028   TS_RX_SEC_HI     RO      0x00000000  15:0 seconds, bits 47:32
0x02C   TS_RX_NS         RO      0x00000000  29:0 nanoseconds
0x030   TS_TX_POP        RC      0x00000000  as TS_RX_POP, for the transmit FIFO
0x034   TS_TX_SEC_LO     RO      0x00000000  as TS_RX_SEC_LO
0x038   TS_TX_SEC_HI     RO      0x00000000  as TS_RX_SEC_HI
0x03C   TS_TX_NS         RO      0x00000000  as TS_RX_NS
0x100   COUNTER k        RC, RO  0           counter k = 0 to 31, low word at 0x100 + 8k
                                             (RC), high word at 0x104 + 8k (RO)
======  ===============  ======  ==========  ================================================

``PORT_STATUS`` resets to 0x2 on a merge-capable port (bit p of
``merge_mask``) and to 0 on any other port. ``PORT_PCP_MAP`` resets to the
map that gives PCP i the class i x C / 8 for C classes: 0x00FAC688 for 8
classes, 0x006D2240 for 4 and 0x00249000 for 2. A class field is taken
modulo the class count.

A read of ``TS_RX_POP`` with the FIFO not empty returns ``VALID`` set,
removes the oldest entry and copies its time into the three registers that
follow. A read of an empty FIFO returns ``VALID`` clear and leaves those
registers as they were. ``OVERFLOW`` reports that an entry was lost because
the FIFO was full since the last pop, and the pop clears it.

Counters
~~~~~~~~

Each port has 32 counters of 64 bits, cleared only by ``rst_n``. Read the
low word first. That read latches the high word of the same counter, and
the next read of that counter's high word returns the latched value. A read
of a high word whose low word was not the last counter word read returns
the high word as it is. Counters not listed read zero.

=====  ===================  ====================================================
k      Name                 Counts
=====  ===================  ====================================================
0      RX_FRAMES            Frames received good
1      RX_OCTETS            Octets of good frames, from destination address to
                            FCS
2      TX_FRAMES            Frames sent
3      TX_OCTETS            Octets of frames sent, from destination address to
                            FCS
9      RX_FCS               Frames ended with ``RxFcs``
10     RX_RUNT              Frames ended with ``RxRunt``
11     RX_OVERSIZE          Frames ended with ``RxOversize``
12     RX_CODE              Frames ended with ``RxCode``
13     RX_FRAGMENT          Reassemblies discarded with ``RxFragment``
14     RX_ABORT             Frames ended with ``RxAbort``
16+r   DROP_r               Frames or copies dropped for ``gft_drop_e`` value r
                            (r = 1 to 15)
=====  ===================  ====================================================

On the CPU port, received frames are injected frames and sent frames are
extracted frames, and octets exclude the metadata words. The section Drop
reasons says at which port each drop is counted.

Driver calls
------------

Each driver call of the requirements is a register sequence. "Poll" means
read the register until the named bit is clear. A PSLVERR on any access of a
sequence stops the call with an error, and the tables above say what caused
it.

gcl_write(port, bank=ADMIN, idx, gates, interval_ns, op)
  Write ``GCL_SEL`` = port, ``GCL_INDEX`` = idx, ``GCL_GATES`` = gates,
  ``GCL_INTERVAL`` = interval_ns and ``GCL_WRITE`` = op (0 SET, 1
  SET_AND_HOLD, 2 SET_AND_RELEASE). For the example gcl_write(port=3,
  idx=0, gates=0x80, interval_ns=25000, op=SET_AND_HOLD) the values are 3,
  0, 0x80, 25000 and 1. Further entries only need ``GCL_GATES``,
  ``GCL_INTERVAL`` and ``GCL_WRITE``, because the index advances. Errors: an
  engine above N, an index at or above the depth, operation 3, or a commit
  pending on the engine. Only the admin bank can be written, and the
  operational list keeps running.

gcl_commit(port, base_time, cycle_ns, ext_ns)
  In block e = port write ``GCL_LEN``, ``GCL_BASE_SEC_LO``,
  ``GCL_BASE_SEC_HI``, ``GCL_BASE_NS``, ``GCL_CYCLE`` (250000 in the
  example) and ``GCL_EXT`` (2000), then ``GCL_COMMIT`` = 1. ``GCL_STATUS``
  reads ``PENDING`` until the swap. Wait for ``SWAPPED`` (or for bit e of
  ``IRQ_SWAP``) and read the swap time from ``GCL_SWAP_SEC_LO``,
  ``GCL_SWAP_SEC_HI`` and ``GCL_SWAP_NS``. Errors: a commit already pending,
  a length of 0 or above the depth, a cycle of 0, a base ns of 10^9 or
  more.

stream_add(id, match, dmac, vid, tc, frer, history, reset_ticks)
  With match=DMAC_VID, load the stream table entry: ``TBL_DATA0`` = dmac
  bits 31:0, ``TBL_DATA1`` = dmac bits 47:32 | vid << 16 | (id & 0xF) << 28,
  ``TBL_DATA2`` = id >> 4 | tc << 4 | 1 << 7, the other words 0, and
  ``TBL_CMD`` = 0x0000_0022 (TABLE 2, OP ``TblAdd``). Poll ``BUSY``. ``ERR``
  set means that both buckets and the stash are full. With a masked match,
  write the rule format instead with ``TBL_CMD`` = (0x8000 + rule) << 16 |
  0x21. Then write the stream filter row (TABLE 3, ``TblWrite``, INDEX id)
  with bit 16 valid and the max SDU and gate fields, and the FRER row
  (TABLE 4, ``TblWrite``, INDEX id) with mode (1 PASS, 2 SPLIT, 3 RECOVER)
  in bits 1:0, the split mask in 18:2, history in 25:19, reset_ticks in
  41:26 and the keep flag in 42. For the example (id=17, vid=40, tc=7,
  RECOVER, history=32) ``TBL_DATA0`` of the FRER row is 3 | 32 << 19 |
  (reset_ticks & 0x3F) << 26 and ``TBL_DATA1`` is reset_ticks >> 6. FRER
  answers ``ERR`` for a history outside 2 to the build's history or a
  stream at or above the stream count. Writing the FRER row resets the
  stream's recovery state.

frer_stats(id)
  For c = 0 to 6 write ``TBL_CMD`` = (0x8000 + 8 id + c) << 16 | 0x40
  (TABLE 4, ``TblRead``), poll ``BUSY`` and read counter c from
  ``TBL_DATA0`` (bits 31:0) and ``TBL_DATA1`` (bits 63:32). The counters are
  passed, discarded, out of order, rogue, lost, resets and latent errors.
  Writing ``TblWrite`` at the same index clears one counter.

psfp_meter(id, cir_kbps, cbs, max_sdu)
  Read the stream filter row (TABLE 3, ``TblRead``, INDEX id), replace bits
  10:0 with max_sdu, 48:17 with cir_kbps, 72:49 with cbs and set bit 121
  (meter used), and write the row back with ``TblWrite``. The meter is not
  in this release: its fields are stored and read back, and every frame is
  green. Max SDU is in this release.

ptp_adjust(ppb)
  Write ``TB_INCR_FRAC`` and then ``TB_INCR_NS`` with the increment
  round(12.5 x 2^32 x (1 + ppb / 10^9)). For ppb = -412 the increment is
  0x0C_7FFF_A999, so ``TB_INCR_FRAC`` = 0x7FFFA999 and ``TB_INCR_NS`` = 0x0C.
  There is no error case.

ptp_step(delta_ns)
  Write ``TB_STEP_LO`` and ``TB_STEP_HI`` with the signed step and then
  ``TB_CTRL`` = 1. ``TB_STATUS.STEP_BUSY`` reads 1 until every gate engine
  has taken its new position and the step has been applied, and then
  ``IRQ_STATUS.STEP_DONE`` is set. Error: a step or load already busy. A
  load (``TB_CTRL`` = 2) sets the time to the load registers and is carried
  out as a step by the difference.

ts_pop(port, direction)
  Read ``TS_RX_POP`` (or ``TS_TX_POP``) of the port. If ``VALID`` is set,
  read the seconds and nanoseconds registers that follow. If it is clear the
  FIFO was empty. Error: the CPU port or a port above N.

preempt_cfg(port, express_tc_mask, min_frag)
  Write ``PORT_PREEMPT`` = express_tc_mask | 1 << 8 | code << 9 with code
  0, 1, 2, 3 for min_frag 64, 128, 192, 256. Error: a port that is not
  merge capable. Preemption is not in this release: the register is stored
  and read back, and every frame is sent whole as an express frame.
