Greenfield-TSN interface specification
======================================

Greenfield-TSN (``gft_switch``) is an N-port 1 Gb/s time-sensitive Ethernet
switch with one CPU port, built for PLC backplanes. Frames are received on
32-bit port words, stored whole in a 128 KiB shared buffer of 128-byte
cells, forwarded by VLAN and FDB lookup, filtered and deduplicated per
stream, queued per egress port and class, and sent under the control of
per-port gate control lists with a length-aware guard band. A PTP time base
runs the gates and stamps gPTP frames. Software configures the switch over
APB and sends and receives frames through the AXI-Stream CPU port.

This document describes what you see at the switch's ports and registers.
It is written so that you can build the reference model and the tests from
it without reading the RTL. The types and constants it names are those of
the package ``gft_pkg``. N is the build's port count (``CFG.num_ports``),
C its class count and L a stream's FRER history length. The chapter Unit
interfaces at the end fixes the boundaries between the units.

Release contents
----------------

The first release contains every feature in the table below, including
cut-through and preemption. What a feature does not yet do is listed on the
Known issues page.

====================================================  ==============
Feature                                               Release
====================================================  ==============
Port MAC, FCS, length checks, pacing and idle count   this release
VLAN classification, FDB with learning and aging      this release
Trapping of link-local and gPTP frames                this release
Stream identification (hash and masked rules)         this release
Stream filter: stream gates and max SDU               this release
FRER sequence generation, split and recovery          this release
FRER counters passed, discarded, out of order,        this release
rogue, lost
Buffer admission, queues, maximum residence time      this release
Gate control lists, guard band, strict priority       this release
Credit-based shaper                                   this release
Time base, timestamp FIFOs, PPS                       this release
Registers, interrupts, CPU port                       this release
Basic per-port counters (see Counters)                this release
Cut-through                                           this release
Merge sublayer reassembly of received fragments       this release
Preemption with fragmentation on transmit             this release
Meters                                                this release
FRER reset timer                                      this release
FRER latent error test                                this release
Port statistics (RMON counters)                       this release
====================================================  ==============

Top-level ports
---------------

Every signal except the APB group is in the core clock domain ``clk``
(80 MHz, 12.5 ns). The APB slave runs on ``pclk``. Both resets are
active-low, asserted asynchronously and released synchronously to their
own clock by the integrator, because their release is timed like any other
input of that clock. Every output is driven from a flop, except ``pready``
and ``pslverr``, which also follow ``psel`` and ``penable`` in the same
cycle while an access is refused (see Errors).

=========================  =========  =================  ============================================
Signal                     Direction  Width              Meaning
=========================  =========  =================  ============================================
``clk``                    in         1                  Core clock
``rst_n``                  in         1                  Core reset
``rx_data[p]``             in         N x 32             Receive word of port p, lane 0 in bits 7:0
``rx_ctrl[p]``             in         N x 4              Bit i set: lane i holds a control code
``rx_valid[p]``            in         N                  Receive word present
``tx_data[p]``             out        N x 32             Transmit word of port p
``tx_ctrl[p]``             out        N x 4              Bit i set: lane i holds a control code
``tx_valid[p]``            out        N                  Transmit word present
``s_tdata``                in         32                 Injection, ``tdata[7:0]`` is the first byte
``s_tkeep``                in         4                  Injection byte enables
``s_tlast``                in         1                  Last word of an injected packet
``s_tvalid``               in         1                  Injection word valid
``s_tready``               out        1                  Injection word taken
``m_tdata``                out        32                 Extraction data
``m_tkeep``                out        4                  Extraction byte enables
``m_tlast``                out        1                  Last word of an extracted packet
``m_tvalid``               out        1                  Extraction word valid
``m_tready``               in         1                  Extraction word taken
``irq``                    out        1                  Interrupt, level, active high
``pps``                    out        1                  One-cycle pulse when the PTP seconds change
``pclk``                   in         1                  APB clock
``presetn``                in         1                  APB reset
``paddr``                  in         16                 Byte address
``psel``, ``penable``      in         1 each             APB phases
``pwrite``                 in         1                  Write
``pwdata``                 in         32                 Write data
``pstrb``                  in         4                  Write byte enables
``prdata``                 out        32                 Read data
``pready``                 out        1                  Access complete
``pslverr``                out        1                  Access failed
=========================  =========  =================  ============================================

The per-port signals are packed arrays indexed by port, for example
``logic [N-1:0][31:0] rx_data``. The switch takes every receive word in the
cycle it is valid and cannot stop a port. The AXI-Stream ports follow the
usual rules: a word moves in a cycle where ``tvalid`` and ``tready`` are
both high, and a raised ``tvalid`` keeps its data stable until then.

Port words
----------

A port word carries four byte lanes. Lane 0 is bits 7:0 of the data and
goes first on the wire. A lane whose ``ctrl`` bit is set holds one of the
control codes below, and any other value in a control lane is an Error.

===========  =====  =============================================================
Code         Value  Use
===========  =====  =============================================================
Idle         0x07   Fills the gap between frames
Start        0xFB   Begins a frame, always in lane 0
Terminate    0xFD   Follows the last byte of a frame (FCS included)
Error        0xFE   Marks the frame bad
===========  =====  =============================================================

A frame on the wire is a Start in lane 0, six preamble bytes of 0x55 and a
delimiter byte, so the delimiter is lane 3 of the word after the Start.
The frame's bytes follow from lane 0 of the next word, the FCS last, and a
Terminate takes the lane after the last FCS byte. Lanes after the Terminate
hold Idle. For example, a 64-byte frame takes a Start word, a preamble word
ending in the delimiter, 16 data words and a word with Terminate in lane 0
and Idle in lanes 1 to 3. The delimiter is the SFD (0xD5) for every
express frame. The other delimiters belong to the
fragment format (see Frame preemption).

Receive
~~~~~~~

Receive words arrive at most one per cycle, with ``rx_valid`` high. Cycles
without ``rx_valid`` carry nothing and do not count. The port must deliver
the words of a 1 Gb/s line, Idle words included, at 31.25 Mwords/s. The
rule is that two receive words of a port that are n words apart are taken
at least n x 2.56 / 1.001 - 2 cycles apart. A 25-in-64 schedule in whole
cycles at a rate within 1,000 ppm of the transmit rate meets it when no
word is taken more than one cycle late. Cut-through also assumes that
every word of a frame is taken within one cycle of a 25-in-64 schedule that
starts with the frame's delimiter word (see Contents and errors). Outside
a frame, every word other than one with a Start in lane 0 is ignored. The
preamble bytes are not checked. The frame length is the number of bytes
between the delimiter and the Terminate, FCS included. A frame ends bad
when any of the following holds, and the first matching reason in this
order is its error code:

==============  ===============================================================
Error code      Cause
==============  ===============================================================
``RxAbort``     The port was put in soft reset during the frame.
``RxCode``      An Error code, a control code other than Terminate, a Start, or
                a delimiter other than the SFD (other than those of
                Frame preemption on a merge-capable port) was received
                before the Terminate. A Start in lane 0 ends the frame
                and begins a new one, and any other control code ends the
                frame (it has no Terminate).
``RxOversize``  The length is above 2,000 bytes.
``RxRunt``      The length is below 64 bytes.
``RxFcs``       The FCS is wrong.
==============  ===============================================================

The FCS and the stomped FCS are defined in Shared rules of the chapter
Unit interfaces, and a receiver sees a stomped FCS as ``RxFcs``. A bad
frame is dropped at its end, counted in the counter of its error code and
as ``DropRxError``.

The receive stamp of a frame is the PTP time of the cycle in which its
delimiter word was received, less the port's ``RX_LATENCY_NS``.

The receiver needs no gap between frames. The Start of the next frame can
be the word after the last word of a frame, so the gap can be only the
lanes from the Terminate on (1 to 4 bytes), and a Start in lane 0 ends a
frame and begins the next in the same word. The bounds of the buffer and of
FRER rest instead on the spacing of the frames whose header is taken
(Latency budget), good or bad. The receiver passes on a frame's bytes
without the FCS when a Terminate ends it, and every byte otherwise. A
header can be taken before the frame's end only when its byte 17 is passed
on in a word ahead of the frame's last word, which needs 21 bytes passed on
and therefore six data words besides the Start and the delimiter word. Such
a frame takes at least 8 receive words, from its Start to the Start of the
next frame, as with 21 bytes and an Error in lane 1 of the sixth data word,
or 24 bytes ended by the next Start. A frame ended by the next Start shares
that word with the next frame, so the k-th frame whose header is taken
after a frame ends at least 8k - 1 receive words after that frame's last
word. The receiver passes on the last word of a frame one or two cycles
after the receive word that ends it, which adds one cycle to the tolerance
of the rule. The k-th frame whose header is taken after any frame of the
port therefore ends at least (8k - 1) x 2.56 / 1.001 - 3 cycles after it,
which is k x 20.46 - 5.56 cycles.

==================================================  ==========================
Receive rule                                        Shortest
==================================================  ==========================
Gap after the last word of a frame                  None, Start in the next
                                                    word
Receive words of a frame whose header is taken      8
End of the k-th such frame after a frame's end      k x 20.46 - 5.56 cycles
Average spacing of such frames                      20.46 cycles
==================================================  ==========================

Good frames are at least 64 bytes long, so they take at least 19 receive
words and end further apart than this.

Transmit
~~~~~~~~

A transmitter sends a word, frame or Idle, in exactly 25 of every 64
cycles. A six-bit count a starts at 0 when the port leaves reset and takes
the value (a + 25) mod 64 every cycle, and ``tx_valid`` is high in each
cycle where a + 25 is 64 or more. Idle words are valid words too, so
``tx_valid`` follows this pattern whether or not a frame is being sent, and
it is low only while the port is in reset. The PCS takes every valid word.

The gap after a frame, counted in bytes from the Terminate up to the next
Start, averages exactly 12 bytes, and every Start is in lane 0. A deficit
count d between 0 and 3 is kept for this. It is 0 when the port leaves
reset. For a frame of B bytes (FCS included) let r = B mod 4.

* If r is 0 the gap is 12 bytes.
* If d + r is 3 or less, the gap is 12 - r bytes and d becomes d + r.
* Otherwise the gap is 16 - r bytes and d becomes d + r - 4.

A frame may start after a longer gap when nothing is ready to send. The
transmit stamp of a frame is the PTP time of the cycle in which its
delimiter word is sent, plus the port's ``TX_LATENCY_NS``. At 1 Gb/s a
frame of B bytes holds the wire for (8 + B) x 8 ns, which this document
calls its wire time.

Frame preemption
----------------

A merge-capable port (bit p of ``merge_mask``) with ``PREEMPT_EN`` set has
two transmit contexts. Frames of the classes in ``EXPRESS_MASK`` are sent as
express frames, and frames of the other classes as preemptable frames. An
express frame can interrupt a preemptable frame, which is then sent as
several mPackets and put together again by the receiver at the far end. On
any other port, and while ``PREEMPT_EN`` is clear, every frame is an express
frame. Uplinks carry whole frames only. A write of ``PORT_PREEMPT`` applies
to frames picked after it, and a preemptable frame already started is
finished in its own context with the ``MIN_FRAG`` it started with. While
``PREEMPT_EN`` is clear and such a frame is unfinished, at most three
express frames are picked or cut through after the write, and then none
until the preemptable frames picked before the write have been sent. A
class is not picked for the express context, and no copy of it cuts
through to the port, while the preemptable context still holds a frame of
it.

mPackets
~~~~~~~~

Each mPacket is a Start, six preamble bytes, a delimiter, its bytes and a
Terminate, and the gap between mPackets follows the rules of Transmit. The
size of an mPacket is the number of its bytes after the delimiter, and its
wire time is (8 + size) x 8 ns. The frame bytes of a preemptable frame are
its bytes as edited for the port, without the FCS.

==============  ===============  ==================================================
mPacket         Delimiter        Bytes after the delimiter
==============  ===============  ==================================================
Express frame   SMD-E 0xD5       Frame bytes, FCS
First fragment  SMD-Sf           Frame bytes, check value
Continuation    SMD-Cf           Fragment count byte, frame bytes, check value
==============  ===============  ==================================================

The frame number f (0 to 3) counts the SMD-S delimiters sent on the port,
modulo 4, from 0 when the port leaves reset or soft reset. A frame whose
first mPacket ends before its delimiter is sent, or is not sent at all (see
Ending a frame early), takes no number. A frame sent again after its
remainder was abandoned counts as a new frame. SMD-S0
to SMD-S3 are 0xE6, 0x4C, 0x7F and 0xB3, and SMD-C0 to SMD-C3 are 0x61,
0x52, 0x9E and 0x2A. The first continuation of a frame has fragment count
0, and each next one adds 1 modulo 4. The fragment count byte for 0 to 3 is
0xE6, 0x4C, 0x7F and 0xB3.

The check value of an mPacket is computed like an FCS over that mPacket's
bytes after its delimiter (the fragment count byte included) and sent least
significant byte first. In the final mPacket of a frame it is sent as it is,
and in any other mPacket it is XORed with ``McrcXor`` (0x0000FFFF), which
inverts its first two bytes on the wire. A preemptable frame that is not
preempted is one mPacket with SMD-Sf and its normal FCS.

Fragment boundaries
~~~~~~~~~~~~~~~~~~~

A preemptable frame can be split only after a multiple of four frame bytes,
counted from its first byte. Such a boundary is allowed when the mPacket
that would end there and the continuation that would follow it are each at
least ``MIN_FRAG`` bytes in size. A frame shorter than the smallest size in
the table below is therefore never split.

========  ========  ================================================
MIN_FRAG  Bytes     Smallest frame that can be split (FCS included)
========  ========  ================================================
0         64        123
1         128       251
2         192       379
3         256       507
========  ========  ================================================

Preemption and resume
~~~~~~~~~~~~~~~~~~~~~

When an express frame is ready to be sent while a preemptable mPacket is on
the wire, that mPacket ends at its first allowed boundary not yet sent, with
its check value XORed as above. When it has no allowed boundary left, it
runs to the end of its frame. The express frame follows after the gap. An
express frame therefore waits for at most ``MIN_FRAG`` + 3 bytes of the
mPacket (its check value included) when an allowed boundary is left, and
otherwise for the rest of the mPacket, which is then shorter than
2 x ``MIN_FRAG`` bytes. The scheduler accounts for this wait in the
projected first byte of an express frame (see Egress scheduling).

Express frames ready back to back are all sent before the preemptable frame
resumes with a continuation, and a continuation can be preempted again at
its own allowed boundaries. A preemptable mPacket, a first mPacket as well
as a continuation, begins in the merge sublayer only once every express
frame picked for the port and every cut-through copy claimed for it has
sent its Start (see Preemption contexts). A preemptable frame never
interrupts another, so a started preemptable frame is finished or
abandoned before the next one starts.

A preemptable frame starts, and a suspended frame resumes, only when all of
it that remains ends before its class's gate closes, by the rule of Egress
scheduling with the remaining mPacket's wire time. A suspended frame that
cannot resume before its class's gate closes is abandoned when the gate
closes. No continuation of it is sent, so the receiver discards its
reassembly at the next SMD-S. The frame keeps its cells and is sent again
whole, from its first byte and with a new frame number, when its gate next
allows, ahead of the other frames of its class. This keeps a remainder
stranded at every close from blocking the other preemptable classes.

Hold and release
~~~~~~~~~~~~~~~~

While the port's gate engine has hold set (SET_AND_HOLD, see Gate control
lists), the preemptable mPacket on the wire ends at its first allowed
boundary as if an express frame were ready, and no preemptable mPacket
starts. The last preemptable mPacket ends at most (2 x ``MIN_FRAG`` + 32)
x 8 ns after hold is set, so a list that sets hold at least that long
before an express window opens that window with the line free of
preemptable traffic. When hold clears (SET_AND_RELEASE), a suspended frame
resumes and new preemptable frames can start, each under the fit rule
above.

The merge sublayer decides each boundary a few words ahead of the wire. A
release more than 200 ns before the last frame byte ahead of an allowed
boundary is sent does not end the mPacket there, a release after it finds
the mPacket ended and resumes the frame, and a release in between can do
either. In every case the frame arrives whole (see Requests that meet).

Ending a frame early
~~~~~~~~~~~~~~~~~~~~

A frame or mPacket ended early, by a soft reset of the port or by the gate
rule of Egress scheduling, ends in its next valid word, which holds Error
in every lane. The receiver sees it as ``RxCode``.

A preemptable mPacket whose data does not arrive in time for a word slot
ends in that slot with an Error word, and its frame is then ended as by the
gate rule, so no continuation of it is sent. This never happens in normal
operation.

When the gate rule ends a preemptable frame, only its mPacket on the wire
ends this way. Every other mPacket of the frame that has not sent its Start,
the first mPacket included, is withdrawn, and no word of it is sent. No byte
of the frame therefore leaves after its class's close. A frame whose first
mPacket was sent whole is left open at the receiver, which discards it at
the next SMD-S as an abandoned remainder. The frame keeps its cells and is
sent again whole, as Early end at a gate close describes.

A swap can also pull in the close of a preemptable frame that has been
picked but has not reached the merge sublayer. The merge sublayer checks
the gate of the frame's class when it takes the frame's first word, and
hands the frame back unsent when that gate is shut or closes less than
250 ns later. It also hands back a frame while an older frame of its class
is still to be resent (see Early end at a gate close). No word of the frame
is sent and it takes no frame number.
It is held and sent again like a frame ended early. A frame needs at least
576 ns of wire time, so a frame that could end before its close is never
handed back this way.

The transmitter drops every word of an ended frame that is still on its way
to it, and the frame's reader closes the frame at its next word, whatever
earlier frames of the context still wait for. The drop therefore ends
within the close bound of 26 cycles (325 ns) after the end, in either
context. For a preemptable frame the cycles in which an express frame is on
the wire or ready to go are not counted, because the end of the cut mPacket
waits for them. The end is the Error word of a frame or mPacket ended on the wire,
the Start slot of an express frame handed back, and the cycle in which the
merge sublayer withdraws or refuses a preemptable frame. The words of the
drop never reach the wire.

When transmit port p is put in soft reset, its mPacket on the wire ends
this way, a suspended preemptable frame is released with the frame being
sent, without a drop count, and its queued copies are dropped
(``DropSoftReset`` at p). No continuation of it is sent. After the
release the frame number restarts at 0, so the receiver at the far end
discards any reassembly still open at the first SMD-S.

When receive port p is put in soft reset, the mPacket being received ends
with ``RxAbort``, and a reassembly open on p, suspended or not, is dropped
as a frame ending with ``RxAbort`` (``DropSoftReset``). After the release
no reassembly is open, so a continuation of the old frame is discarded as
below.

Reassembly
~~~~~~~~~~

The receiver reassembles one preemptable frame at a time and passes express
frames between its mPackets straight through. A non-final mPacket is
recognised by its check value matching the FCS XOR ``McrcXor``. The
reassembled frame, its final check value counted as its FCS, is then
checked for length like any other frame. A reassembly is discarded, its
frame is counted as ``RxFragment`` and ``DropRxError``, and nothing of it is
delivered, in the cases below.

=======================  ============================================================
Reassembly error         Cause
=======================  ============================================================
Delimiter                A continuation arrives with no reassembly open (lost start),
                         or with a frame number other than the open one.
Fragment count           A continuation arrives with a fragment count byte that is not
                         the next one (a missing or repeated fragment).
Lost end                 An SMD-S arrives while a reassembly is open. The new frame
                         then starts.
Bad mPacket              An mPacket of the open reassembly ends bad (a check value
                         that matches neither form, a code error, or the frame grows
                         above 2,000 bytes).
=======================  ============================================================

Each continuation that arrives with no reassembly open is an error of its
own, so a lost start followed by two continuations counts two Delimiter
errors and two frames as ``RxFragment``. Such a frame holds no bytes. It is
passed to the switch after its continuation ends, once the preemptable
stream of the port has had no frame end for the lost-start gap below and
no reassembled frame is open, so its ``DropRxError`` is counted after the
last word of the continuation. A frame that starts while the empty frame
waits is passed first, and the empty frame then waits for the gap after
that frame's end. The end of a continuation that arrives with no
reassembly open is not a frame end for this gap. The gap is the ingress
close bound of Buffer admission plus 2 cycles, and at least 53 cycles.

=====================  =========  ==========  ==========
Build                  3 ports    8 ports     16 ports
=====================  =========  ==========  ==========
Lost-start gap         53 cycles  57 cycles   105 cycles
=====================  =========  ==========  ==========

At most seven such empty frames wait at a time. A lost start that finds
seven waiting counts its Delimiter error, and no frame is passed for it.
An empty frame carries the receive stamp of the latest lost start.

Preemption counts
~~~~~~~~~~~~~~~~~

Each merge-capable port counts the following events in its port statistics
(see Port statistics).

=======================  ============================================================
Count                    Event
=======================  ============================================================
Fragments sent           A continuation mPacket is sent to its Terminate.
Holds                    Hold goes from clear to set while ``PREEMPT_EN`` is set.
Abandoned remainders     A frame whose first mPacket was sent whole ends without its
                         final mPacket, because it is abandoned at its gate's close
                         or ended early by the gate rule.
Fragments received       A continuation mPacket ends good and is appended.
Frames reassembled       A preemptable frame of two or more mPackets is delivered good.
Delimiter errors         A reassembly error of kind Delimiter.
Fragment count errors    A reassembly error of kind Fragment count.
Lost end errors          A reassembly error of kind Lost end.
Bad mPacket errors       A reassembly error of kind Bad mPacket.
=======================  ============================================================

Forwarding
----------

Classification
~~~~~~~~~~~~~~

A frame whose EtherType field (bytes 12 and 13) is 0x8100 is tagged, and
its tag gives the PCP, the DEI and the VID. Only one tag is parsed. An
untagged frame takes the port's ``PVID`` and ``DEFAULT_PCP``, and a frame
tagged with VID 0 takes the ``PVID`` and its own PCP. A frame with VID
0xFFF is dropped (``DropVlan``). The traffic class is the port's
``PORT_PCP_MAP`` entry for the PCP unless the frame's stream sets a class.
When the port's ``INGRESS_FILTER`` is set and the port is not in the VLAN's
member mask, the frame is dropped (``DropVlan``).

Trapping
~~~~~~~~

A frame received on port 0 to N-1 whose EtherType (after the VLAN tag and
the R-tag, if any) is 0x88F7 is trapped with reason ``TrapPtp``. Any other frame whose
destination address is 01-80-C2-00-00-00 to 01-80-C2-00-00-0F is trapped
with reason ``TrapLinkLocal``. A trapped frame goes to the CPU port only,
unedited, is not learned and does not take part in stream filtering or
FRER. Injected frames are never trapped. A frame dropped by the VLAN
checks is not trapped. ``TrapLearnMiss`` is not produced in this release.

Forwarding database
~~~~~~~~~~~~~~~~~~~

The FDB holds 4,096 entries in 1,024 buckets of four ways. An entry holds
a MAC address and a VID as its key, a port mask (one bit for a unicast
entry, any bits for a multicast entry, bit N for the CPU port), a static
flag and an age bit. The bucket of a key is given by the hash in Shared
rules of the chapter Unit interfaces.

The destination lookup uses the destination address and the frame's VID.
On a hit the frame goes to the entry's mask. On a miss, and for the
broadcast address without an entry, it is flooded to the VLAN's member
mask. The final mask is that mask, limited to the VLAN's members and to
ports that are enabled and not in soft reset, less the ingress port. An
empty final mask drops the frame (``DropNoDest``).

When ``LEARN_EN`` is set, every frame with a unicast source address that is
not trapped, not directed and not dropped by the VLAN checks places a
learning request in an eight-entry queue when its header is classified, so
a frame that later ends bad can still be learned. A request that finds the
queue full is dropped and counted in ``SW_LEARN_DROPS``. A request is
served as one read and at most one write of the source address's bucket:

* a static entry of the key is left as it is,
* a dynamic entry of the key gets the ingress port as its mask and its age
  bit set,
* otherwise a new dynamic entry with its age bit set goes into the lowest
  free way, and when there is none the request is dropped and counted.

When ``AGE_PERIOD`` is not 0, aging visits one bucket at a time, in order
and wrapping after the last. A visit becomes due when ``AGE_PERIOD`` ticks
have passed since the previous one became due, but never sooner than 32
clock cycles after it, and the ticks of the next period are counted from
then. A faster setting is therefore held to one visit every 32 cycles, the
rate that the table's port can always serve next to learning and table
commands, and a due visit is always made before the next one becomes due.
In each valid dynamic entry
it clears a set age bit or removes the entry when the bit is already clear,
so an entry not refreshed is removed between one and two sweeps after its
last refresh. A sweep visits the ``fdb_entries / fdb_ways`` buckets (1,024
in every build), so at the fastest setting it takes 32,768 cycles. Static entries are never aged or learned over. An entry added by
software has its age bit set.

VLAN table
~~~~~~~~~~

The VLAN table holds for each VID a member mask and an untagged mask
(bit N for the CPU port). A copy leaves a port in the untagged mask without
a VLAN tag and any other port with a tag that carries the classified PCP,
the received DEI (0 for a frame received untagged) and the classified VID.
The table is all zero after ``rst_n``, so no VID has members until software
writes it.

Stream identification
~~~~~~~~~~~~~~~~~~~~~

Every frame that is not trapped or directed is looked up in the stream
table with its destination address and VID. A miss is tried against the
masked rules, and the lowest matching rule wins. A match gives the stream
number, and the stream's class replaces the frame's class when its class
valid bit is set. A stream class at or above C is taken as C - 1. The hash table has two banks of ``num_streams / 2``
buckets of four ways, indexed by the two hashes of Shared rules, and a
stash of eight entries. An add goes to the
emptier of its two buckets (bank 0 on a tie), then to the stash, and is
refused only when all three are full.

Frame edits
~~~~~~~~~~~

Each copy is edited on its way out. The VLAN tag is pushed, rewritten or
removed as above. An R-tag (see Shared rules) is inserted after the VLAN
tag, or after the source address when the copy leaves untagged, or is
removed. The FCS is computed anew. A copy shorter than 64 bytes after its
edits is padded with zero bytes ahead of the FCS up to 64 bytes. Edits can
lengthen a copy to 2,010 bytes, which is sent as it is.

CPU port
--------

The CPU port is port index N. Each injected packet is one metadata word
followed by the frame without its FCS. The last word has ``tlast`` set and
``tkeep`` filled from bit 0, and every other word has all four bytes. The
metadata formats are given in CPU port metadata of the chapter Unit
interfaces.

A directed frame goes to the ports in its mask (bit N is ignored) in the
class it names, without lookup, learning, VLAN checks, stream filtering,
FRER or VLAN edits. A directed frame is sent to the ports in its mask
whether or not they are enabled; ports in soft reset are left out. Any other injected frame is forwarded like a frame
received on port N, with port N's VLAN and PCP settings, and never back to
the CPU port. An injected frame shorter than 60 bytes is dropped
(``DropShort``), and one longer than 1,996 bytes is dropped as
``RxOversize``. When the capture bit is set, each port that sends the
frame pushes a transmit timestamp entry.

Frames reach the CPU when they are trapped or when port N is in their
final mask. Each extracted packet is three metadata words followed by the
frame without its FCS, as edited for the CPU port (a trapped frame is not
edited). Extracted frames leave in strict priority of their class, and the
CPU port has no gates. Each frame is picked by strict priority when the port
picks it, up to two frames ahead of the frame on ``m_tdata``, and a frame of
a higher class that arrives after the pick waits behind the picked frames.
``s_tready`` is low during ``rst_n`` and while the CPU port is in soft
reset or disabled.

Stream filter
-------------

A frame of a stream whose stream filter row is valid is checked twice. At
classification, when the row's gate used bit is set and its stream gate is
closed, the frame is dropped (``DropStreamGate``). At its end, when the max
SDU is not 0 and the frame's received length without FCS is larger, it is
dropped (``DropMaxSdu``). A frame dropped by its stream gate takes no part
in FRER and draws no sequence number, and a FRER copy over its max SDU
releases its number (see FRER). The stream gates are the 16 gate bits
of gate engine N.

Meters
~~~~~~

A valid stream filter row with its meter used bit set has a two-rate,
three-color meter in the manner of MEF 10, color-blind and with the
coupling flag clear. It has a committed bucket filled at the CIR up to the
CBS and an excess bucket filled at the EIR up to the EBS. The rates are in
kbit/s and the burst sizes in bytes, as the row holds them.

The arithmetic is exact integer arithmetic in millibits (1/1,000 bit), so
nothing is rounded. The meters keep their own time t, which counts up by
one every 80 clock cycles (1 us) from ``rst_n`` and does not follow
``TICK_DIV`` or steps of the time base. Each bucket holds a signed level.

=====================  ========================================================
Quantity               Value in millibits
=====================  ========================================================
Committed limit        CBS x 8,000
Excess limit           EBS x 8,000
Fill over dt us        CIR x dt (committed), EIR x dt (excess)
Charge of a frame      L x 8,000, L the received length without FCS
=====================  ========================================================

Writing the row (``TblWrite``) sets both buckets to their limits at the
time of the write. Filling a bucket from its last update to time t adds
the fill over the elapsed time and then limits the level to the bucket's
limit, so a bucket is never above its limit. Filling is only done when it
is needed below, and the result does not depend on how often it is done.

The meter acts twice on a frame, as follows.

1. At the header, when the frame passes its stream gate, both buckets are
   filled to the time of the lookup, without storing the result. The frame
   is green when the committed level is above 0, else yellow when the
   excess level is above 0, else red.
2. At the frame's end, a green or yellow frame whose header was not
   dropped has both buckets filled to the time of the charge and stored,
   and its charge is then taken from the bucket of its color. A frame is
   charged whether it then ends good or bad, and whatever its fate at
   max SDU, FRER or admission. Because the charge follows the color, a
   level can go below 0.

A red frame is dropped at the header (``DropMeter``), is not charged, and
takes no part in FRER. A frame dropped by the VLAN checks, by an empty
final mask or by its stream gate is not metered. A yellow frame is marked
drop eligible inside the switch, which keeps it out of the shared pool at
admission (see Buffer admission), and it leaves the switch unchanged. With
EIR and EBS at 0 the meter is a single-rate, two-color meter, and this is
what ``psfp_meter`` sets up.

The lookup of a frame takes place within 4 us after the cycle of its
delimiter word, and its charge within 4 us after its last word was
received. A frame's color sees the charge of every earlier frame of its
stream that ended at least 5 us before the frame's delimiter word. For an
earlier frame that ended closer than that, whether its charge is seen is
free. Tests that predict colors frame by frame must leave that margin, or
a margin in the levels that covers the uncertainty of the times.

FRER
----

The FRER row of a stream sets its mode.

=======  ==========================================================================
Mode     Behaviour
=======  ==========================================================================
0 off    No FRER function.
1 PASS   The frame passes unchanged, and nothing is counted.
2 SPLIT  A sequence number is drawn for each frame of the stream that passes the
         stream filter, starting at 0 after the row is written and wrapping at
         65,535. The destination mask is replaced by the split mask, less the
         ingress port and ports disabled or in soft reset, and every copy has an
         R-tag with the number inserted. A frame that already has an R-tag keeps
         it and draws no number. Such a frame is still sent to the split mask,
         with its own R-tag.
3        Recovery as below. Copies leave with the R-tag removed unless the row's
RECOVER  keep bit is set. A frame without an R-tag passes without recovery.
=======  ==========================================================================

Recovery state
~~~~~~~~~~~~~~

A RECOVER stream has a committed state: a recovery number R, a history of L
bits h[0] to h[L-1] where h[i] tells that number R - i was committed, and a
take-any flag, set when the row is written. For a sequence number s let d be
s - R, taken modulo 65,536 as a signed value from -32,768 to 32,767. Without
take-any, s is

* rogue when d <= -L, which is behind the window,
* rogue when d >= L and the row's ``ROGUE_AHEAD`` bit is set,
* rogue when d >= 32,768 - L and ``ROGUE_AHEAD`` is clear,
* a duplicate when -L < d <= 0 and h[-d] is set,
* new otherwise, and with take-any set every number is new.

The ``ROGUE_AHEAD`` bit (bit 95 of the FRER row, 0 after ``rst_n`` and after
a row write that leaves it clear) selects between two rules for a number
far ahead of the window.

=================  ==========================================================
``ROGUE_AHEAD``    A stray number s = R + d with d >= L on a running stream
=================  ==========================================================
0, restart         s is new when d < 32,768 - L. Its commit restarts the
                   window at s and counts the numbers it skips as lost. The
                   good numbers after R that follow it are then behind the
                   window and rogue, until the stream's numbers pass s or
                   the reset timer sets take-any. With d >= 32,768 - L, s
                   is rogue, because a late copy of a number of the old
                   window would otherwise lie ahead of the restarted one
                   and pass a second time.
1, IEEE 802.1CB    s is rogue, discarded (``DropFrerRogue``) and counted
                   rogue, and R and the history do not change, so the next
                   good numbers R + 1, R + 2 and on pass as before.
=================  ==========================================================

The restart rule departs from IEEE 802.1CB, whose rule the bit set selects.
With the standard's rule a short history stops the stream after a single
number lost on both paths: at L = 2, once R + 1 is lost, every later number
is rogue until the reset timer sets take-any. The restart rule avoids that,
at the cost of the stray number above. With either rule, while take-any is
clear, recovery passes each number at most once among the copies judged
between the same two writes of the row, because R only moves forward, a
committed number keeps its history bit until it leaves the window, every
number behind the window is rogue, and a restart never puts a number of
the old window ahead of the new one. This holds as long as no copy arrives
32,768 - L or more numbers after the window has passed it, which is far
beyond any skew that the history can bridge. A copy judged before a write
of the row and passed after it commits nothing, so its number can pass
once more among the copies judged after the write, at most once for each
such old copy (Copies and records).

Committing s passes one copy of s and updates the state as follows, and
only a commit changes R, the history or take-any.

* With take-any set, R becomes s, only h[0] is set and take-any clears.
* With 0 < d, the history shifts up by d and h[0] is set. Every clear bit
  shifted out beyond h[L-1] counts one lost frame, and when d > L the d - L
  numbers that never entered the window count as lost too. R becomes s.
  With d >= L the whole window is restarted at s, and the lost counter goes
  up by d less the number of bits set in the history before the commit.
* With -L < d <= 0, h[-d] is set.
* With d <= -L, the window does not change. If the number was counted as
  lost while a copy of it was pending, the lost counter goes down by one,
  but never below 0. A number that fell behind the window because its
  stream returned to take-any by the reset timer was never counted, so the
  counter stays. A copy from before a row write commits nothing (Copies
  and records).

A commit without take-any and with d other than 1 counts as out of order.

Copies and records
~~~~~~~~~~~~~~~~~~

A copy's record lives from its header until its outcome is final. A record
is in flight from its header until its end is taken, or for a passed copy
until its done message is taken, and each record in flight belongs to a
frame that the context's writer still holds: the open frame, a closing
frame, or an ended frame at or waiting for the end stage. A port context
holds at most 1 + 5 + Q such frames, where Q is the number of ended frames
its end queue holds (the row Ended frames held of Buffer admission), and
the CPU context 1 + 2 + 3. Each context has one record in flight for every
frame its writer can hold, so a header never lacks one while its writer
keeps within its queues. Two paths can therefore hold different pending
numbers of one stream at the same time. The express context of a port has
six more records for the copies that wait for a cut-through commit after
their end (see FRER and cut-through). A record kept for a commit stays
where it is and no longer counts as in flight.

=====================================  ==================================
Records                                Count
=====================================  ==================================
In flight, a port context              1 + 5 + Q
In flight, the CPU context             1 + 2 + 3 = 6
Kept for a commit, an express context  6
All records on N ports                 2N (1 + 5 + Q) + 6 + 6N
=====================================  ==================================

The records follow Q on every build, so an end queue that holds more ended
frames brings as many more records to each port context. A header of a
RECOVER stream with an R-tag that finds no free record of its context is
discarded (``DropFrerDuplicate``) and not counted in the FRER counters.
Otherwise, at header time the copy is checked against the committed state
and then against the records of every context for the same stream and
number.

=========================================  =========================================
Finding at header time                     Result
=========================================  =========================================
Rogue                                      Discarded (``DropFrerRogue``)
Duplicate                                  Discarded (``DropFrerDuplicate``)
New, no record of s                        Accepted: stored, record made
New, one record of s                       Parked: stored, record made
New, two records of s                      Discarded (``DropFrerDuplicate``)
=========================================  =========================================

Accepted and parked copies are stored, and each stored copy is decided at
its own end. An accepted copy can also cut through (see FRER and
cut-through). A discarded copy also makes a record, which is no partner of
any other copy and is released at the copy's end, where the copy is counted
(Lanes and waits).

==========================================================  =================================
Finding at the copy's end                                   Result
==========================================================  =================================
Truncated or refused, accepted with cut-through copies,     Not passed, record kept for a
s not committed, wait not run out                           cut-through commit
Discarded at its header, not ended bad                      Counted rogue or discarded as
                                                            its header found, record released
Ended bad, over max SDU, truncated or refused otherwise     Not passed, record released
Good, s committed by a cut-through copy of this frame       Passed, without a second commit
Good, s now a duplicate                                     Discarded, counted discarded
Good, s now behind the window (d <= -L)                     Discarded, counted rogue
Good, another copy of s passed and awaiting its outcome     Waits for that outcome, then is
                                                            judged by this table again
Parked and given up by its context while waiting (below)    Discarded, counted discarded
                                                            when good
Good, the other copy of s was committed                     Discarded, counted discarded
Good otherwise                                              Passed
==========================================================  =================================

A passed copy is enqueued. If at least one of its copies was admitted, s is
committed and the record released, else the record is released without a
commit, or kept for a cut-through commit when the copy is accepted, has
cut-through copies and its wait has not run out (FRER and cut-through). A
copy that cut through is not enqueued and does not count as admitted. The following outcomes fall out of these rules and are the ones
tests should aim at:

* An accepted copy that ends bad, is over max SDU or has no copy admitted
  releases s, and a parked copy of s then passes at its own good end.
* A parked copy that ends good while the accepted copy of s is still
  arriving or waiting for its outcome waits too, because its end is not
  taken until the accepted copy's outcome is final. A parked copy that
  ends bad is released at its end and does not wait. It is discarded if s is
  committed. If s is released, it is judged like any good end at that
  time, so it passes unless s has meanwhile fallen behind the window
  (counted rogue). Passing it ahead of the accepted copy was found by the
  models to lose or duplicate numbers.
* A header whose number is pending but not yet committed never moves the
  window, so a corrupted number of a frame that ends bad has no effect.

The ends of one context are taken in the order of its frames. The frames
behind a parked copy's waiting end therefore wait as well, and they are
decided, enqueued and committed only after the parked copy's outcome is
final. A parked copy waits as long as the accepted copy of its number takes
to end, which for a long frame on the other path is enough time for many
short frames to arrive on the parked copy's path. A context therefore holds
at most the parked copy and one frame behind it. When a second frame behind
the waiting parked copy starts, the parked copy is given up at once:

* it is discarded (``DropFrerDuplicate``) and counted discarded if it ended
  good, and its record is released,
* the accepted copy of its number keeps its role, so the number is passed
  by that copy, or lost if that copy fails too,
* every frame behind it is decided, enqueued and committed as usual.

A frame starts in the cycle its first word is received.

A write of a stream's row (``TblWrite``) starts the stream afresh, and the
records made before it belong to the old stream. A header belongs to the
new stream when the header lane judges it in a later cycle than the one in
which the outcome lane executes the write. The record of a header judged
in the write's own cycle is old, because that header was judged without
the write, and SPLIT numbers follow the same cut (Lanes and waits). Every
record carries a mark of the writes of its stream's row since its header,
2 bits wide:

====  ===================  =====================================================
Mark  Writes since header  Record
====  ===================  =====================================================
0     none                 Current. Its done message and a good cut-through
                           copy commit as described above.
1     one                  Old. Partner only of records with mark 1.
2     two or more          Old, and the partner of no record. The mark stays at
                           2 for any number of further writes.
====  ===================  =====================================================

Every write moves the mark of every record of its stream up by one, so two
records with the same mark below 2 were made between the same two writes,
and partners always come from one stream start. An old record is no
partner of a record made after the write, so a later header of the same
number is judged as if the old copy did not exist. The old copy's good end
is judged against the new state as usual, so it is discarded and counted
discarded when the new stream has already committed its number. Its done
message and its cut-through copies commit nothing. They change neither R,
the history nor take-any and count nothing, so a late commit from before
the write never restarts the new window far from the new stream's numbers.
An old record is not kept for a cut-through commit at its end or done
message, and one already kept is released when its wait runs out.

Each number still passes at most once among the copies of one stream
start, while an old copy that passes can bring its number once more to the
new stream's copies. When the done message of an old passed copy tells
that at least one of its copies was admitted, its partner loses the number
as if it had been committed: a parked partner is discarded at its good end
and counted discarded, and its end no longer waits. When none was
admitted, the partner takes the accepted role as after any failed copy. A
parked copy whose mark reaches 2 loses its number in the same way at that
write, because the accepted copy's outcome can no longer reach it. Its
number then passes by the accepted copy or is lost.

The mark does not count writes, because many of them fit in one record's
life. A parked copy waits for as long as its accepted copy takes to end. An
accepted copy in a 1,522-byte frame has its header near the start of the
frame, and its last word comes about 381 words of 2.56 cycles later (975
cycles). Its end and done message come later still, so the record of a
parked copy waiting on it lives over 1,000 cycles. Two writes of one row
are at least one APB access apart, two ``pclk`` cycles or 3.2 cycles at
50 MHz, because the second ``TBL_CMD`` write is refused until ``BUSY`` has
cleared. About 300 writes can therefore fall within the life of a parked
copy's record, and a count of writes would need 9 bits a record, where the
saturating mark needs 2 bits on every build.

The counters move only when an outcome is final: passed at each commit,
discarded and rogue at the end of each discarded copy, out of order and
lost at commits.
Counter 5 counts the resets of the reset timer: a RECOVER stream with a
non-zero reset time and take-any clear that commits nothing for that many
ticks returns to take-any. A row write restarts the timer, and the pass of
a copy from before the write commits nothing, so it does not restart the
timer. While take-any is set, no reset takes place and none is counted.
Counter 6 counts latent errors (below).

Lanes and waits
~~~~~~~~~~~~~~~

FRER works in two lanes. The header lane takes the header of every frame in
the cycle it arrives, at most one a cycle, and answers ``FrerLatency``
cycles later. It reads the recovery state and the records, makes the
records, and writes only the sequence numbers and restart bits of SPLIT
streams. Every other change of a stream's row is made by the outcome lane,
which takes one operation a cycle. Headers therefore never take a cycle
from the outcome lane, however close together they come.

==========================================  ==================================
Message or event                            Taken by
==========================================  ==================================
Header                                      Header lane
Good end of a copy                          Outcome lane, which answers with
                                            the verdict
End of a copy discarded at its header that  Outcome lane, which counts the
did not end bad                             copy and answers with a verdict
                                            that does not pass
Done message that commits (admitted, s not  Outcome lane
committed)
Good cut-through copy whose record is       Outcome lane
waiting and s not committed
Table command                               Outcome lane
Visit of the sweep                          Outcome lane
End of a copy that is not good (ended bad,  At once, beside the lanes
truncated, refused or over max SDU)
Done message that commits nothing (not      At once, beside the lanes
admitted, s committed, or from before a
row write)
Cut-through copy with nothing to commit     Dropped from the queue
Wait for a cut-through commit run out       At once, beside the lanes
==========================================  ==================================

A context presents one message at a time: the end of its oldest frame,
then, once that copy is passed, its done message, and the next frame's end
only after the done message is taken. A message taken beside the lanes
changes only its own record and the roles of that record's partners, and
the done message of an old passed copy also makes its partner lose the
number (Copies and records). The writer of a frame that ended bad moves on
once its end is taken. The end of a frame that is truncated, refused or
over max SDU gets a verdict that does not pass in a cycle in which the
outcome lane sends no verdict,
because the writer waits for a verdict of every end that did not end bad.
When several contexts are owed such a verdict, they are served round robin.
The sweep takes at least one issue cycle in every 8, and its visit sends
no verdict, so an owed verdict is sent within 8 x (2N + 1) cycles
(assertion ``verdict_owed_bound``).

Messages are taken beside the lanes one a cycle, a record whose wait for a
cut-through commit ran out first and then the contexts round robin. A
message whose own frame has a commit in the outcome lane, issued in its
cycle or on its way, waits until that commit is done, at most 4 cycles,
and a frame has at most one commit in the lane. The waits of the records
kept by one express context run out at least 41.92 cycles apart (FRER and
cut-through), so the waits of at most N x (W / 41.92 + 1) records run out
in any W cycles. Releases take every cycle of a run only while that many
are due, so a release waits at most floor(N / (1 - N / 41.92)) cycles
behind the others. A message of a context waits for the commit of its own
frame and for at most two rounds of the other 2N contexts, one before and
one after that commit, besides the releases, so it is taken within
floor((5 + 2 x 2N + N) / (1 - N / 41.92)) cycles of the cycle it is
presented. The assertions ``expire_wait_bound`` and ``side_wait_bound``
of FRER check these bounds.

A copy discarded by the header lane is counted discarded or rogue, as the
header lane found it, when the outcome lane takes its end. A copy that
ends bad is counted in no FRER counter, whatever its header found, so a
path that delivers only bad frames moves the balance of the latent error
test like a path that loses every number.

The header lane keeps each stream's SPLIT number and a restart bit for
each stream. Headers draw their numbers in the order the header lane takes
them. A row write sets the stream's restart bit, and the first header
judged in a later cycle than the write draws sequence number 0 and clears
the bit, also when it was already in the header lane as the write
executed. A header judged in the write's own cycle draws the old stream's
next number. The bit is set rather than flipped, so any number of writes
with no header between them restart the numbers exactly once, and the
next header draws 0.

The header lane takes what the header pipeline issues, at most one header
a cycle (Latency budget). A frame that ends bad before its header is
taken sheds the header in its parser, so runts reach neither the header
pipeline nor FRER, and frames that end bad after their header was taken
come at most once in 20.46 cycles a port on average (Receive), 0.78
headers a cycle on 16 ports.

Within a cycle the changes are applied as if in this order: the messages
taken beside the lanes, then the header, then the outcome lane's
operation. A header therefore sees every outcome of an earlier cycle. A
header that meets a commit of its own number in its cycle is judged
without that commit, so it is parked against the committing copy's record,
and the commit then treats it like any other copy of a committed number,
which is discarded at its good end. A release in the header's cycle leaves
no record for the header to be parked against.

The outcome lane chooses its operation as follows.

* The sweep takes the cycle when it has had no visit for 7 cycles.
* Otherwise the messages (good ends and committing done messages, round
  robin over the contexts, with the table port as one more member) go
  first in even cycles, and the commit queue (round robin over the
  contexts, below) in odd cycles. When the class that goes first has
  nothing, the other takes the cycle.
* A cycle that neither class takes is a visit of the sweep.

A parked copy's good end does not ask for the lane while its accepted
copy's outcome is not final, and that time is not a wait of the lane. Once
the parked copy is given up, its end asks for the lane like any other. In
any 16 cycles each class goes first in at least 6 that the sweep does not
take, so a member waits for at most M grants of its class, where M is the
number of members, and at most 16 x ceil(M / 6) cycles, counted from the
cycle its message is presented to the cycle it is taken. The second
commit of a context in the queue waits at most twice the bound of the
commit class. The assertions ``end_wait_bound``, ``done_wait_bound`` and
``commit_wait_bound`` of FRER check these bounds.

===================================  =========  ==========  ==========
Bound                                3 ports    8 ports     16 ports
===================================  =========  ==========  ==========
Message members, 2N + 2              8          18          34
End or done message wait             32         48          96
Commit queue members, N              3          8           16
Commit wait                          16         32          48
Second commit of a context           32         64          96
Release of a record after its wait   3          9           25
Message beside the lanes wait        21         55          137
Owed verdict, 8 x (2N + 1)           56         136         264
Sweep visits of one row, at most     8 x S      8 x S       8 x S
apart (S the stream count)           (128)      (1,024)     (2,048)
===================================  =========  ==========  ==========

At the worst legal load of the 16-port build, back-to-back 64-byte frames
of RECOVER streams with an R-tag on every port, 19 receive words apart
(Receive), which is 0.329 frames a cycle, and 5 million frames a second
from the CPU (0.0625 a cycle), each copy takes at
most one outcome cycle for its good end and one for its commit, so the
outcome lane is busy for at most 0.78 of the cycles, and the sweep takes at
least 0.125 of them when it must. The 8-port build needs 0.45. Runts and
frames that end bad take no outcome cycle. The header lane takes 0.39
headers a cycle at this load.

Latent error test
~~~~~~~~~~~~~~~~~

A RECOVER stream whose FRER row has ``LATENT_EN`` set runs the latent
error test of IEEE 802.1CB. It watches the balance of passed and
discarded copies, which stays constant while every one of P paths
delivers every number. The row holds the test's parameters.

================  ===============================================================
Parameter         Meaning
================  ===============================================================
``PATHS``         P, the number of paths, 2 to 7
``DIFFERENCE``    The largest change of the balance that is not an error
``PERIOD``        Time between tests, in units of 1,024 ticks (0 stops the test)
``RESET_PERIOD``  Time between resets of the base, in units of 1,024 ticks (0
                  for no reset after the first)
================  ===============================================================

The balance is B = passed x (P - 1) - discarded, computed from FRER
counters 0 and 1 modulo 2^32. A reset stores B as the base. A test takes
D = B - base modulo 2^32 as a signed number and, when the magnitude of D is
above ``DIFFERENCE``, counts one latent error in counter 6 and sets
``IRQ_STATUS.FRER_LATENT``.

Writing the row resets the base and starts both periods. A test takes
place at the end of every period, and a reset at the end of every reset
period, each counted from its own last occurrence. When both fall due
together, the test comes first. The test and reset times are only as exact
as the sweep over the streams. The sweep runs in the outcome lane and
visits one row in each cycle that the lane has no other work for, and
takes the next cycle after seven cycles without a visit, whatever the load.
Two visits of a row are therefore at most 8 x S cycles apart, where S is
the build's stream count (2,048 cycles at 256 streams), so each test and
reset takes place within that time after it falls due, and the next
period counts from then. The reset timer is checked at the same visits.
The unit of 1,024 ticks is 1.024 ms at the reset ``TICK_DIV`` of 80.

Note that the counts move at each copy's end, so frames in flight at a
test can shift the balance by a few counts. Copies from before a row write
shift it as well, because such a copy that passes is counted nowhere while
its discarded partner is counted discarded (Copies and records), so with a
``DIFFERENCE`` of 0 the first test after a write can count a latent error.
A ``DIFFERENCE`` of a few frames avoids false alarms, while a broken path
moves the balance by one for every number it loses.

Buffer admission
----------------

Cells are charged to the frame's ingress port from the frame's first cell,
and to its class from its decision on (the cells already held are charged
at once). The class is the one the decision names, and the cells of a
frame are charged to one class only, whatever its copies. Let the shared
pool be the sum over the classes of the cells that each class holds beyond
``CLASS_RESERVE``. A request for a cell is granted when all of the
following hold:

* a free cell exists,
* the ingress port holds fewer cells than its ``PORT_CELL_LIMIT``,
* after the decision: the class rule below holds.

The class charge at the decision takes no new cell, and is granted when the
class rule alone holds. The class rule is that the class holds fewer cells
than ``CLASS_RESERVE``, or that the frame is green and the shared pool
holds fewer cells than ``SHARED_LIMIT``. Yellow frames are thereby kept out
of the shared pool. Only a meter makes a frame yellow (see Meters). A
frame whose decision drops it, or gives it no destination, is not charged
to a class, and neither is a frame that ended bad before its decision came.

A frame refused at its first cell is dropped whole, as ``DropPortCells``
when the port limit refused it and as ``DropClassCells`` when no cell was
free. A frame refused at its decision is dropped whole as
``DropClassCells``. A frame refused at a later cell is truncated, marked
bad and dropped at its end as ``DropTruncated``. A frame that ended bad is
counted as ``DropRxError`` (or ``DropSoftReset``) whatever its cells, and a
drop by the decision is counted ahead of an admission refusal. Cells return
to the free list, and leave their port and class, when every admitted copy
has left or been dropped and the writer has finished, unless the cell
becomes a spare (below).

A port context keeps the cell of a frame that ends bad while it holds only
its first cell and is not charged to a class, such as a runt, as its
spare. The cell becomes the spare when the frame is captured, at the latest
in the cycle after the frame's end or after the cell's grant, whichever
comes later, and a decision that comes after that charges no class. The
next frame of the context starts in the spare instead of asking for a cell.
A frame that ends this way therefore takes no cell grant, no frame-table
row and no release from the cell manager, and it is dropped and counted as
above. A frame whose class was charged before it ended bad returns its
cell in the usual way.

A context keeps at most one spare, and the CPU context keeps none. A
context that holds a spare never asks for a first cell. When a runt's cell
is still being requested as the next frame of the context starts, no cell
can be granted to that frame before the runt's, and the runt is captured in
the cycle after its grant. Its cell then becomes the spare and the next
frame starts in it at once, so no second cell is granted and there is no
surplus cell to release.

A spare holds no frame, so ``SW_FREE_CELLS`` counts it as free, while
``PORT_CELLS_USED`` and the port limit do not count it. Free cells and the
cells held by the ports therefore add up to the total in every cycle.
``SW_SPARE_CELLS`` shows how many of the free cells are spares, at most 2N.
Only its own context can start a frame in a spare, so a request can be
refused for want of a free cell (``DropClassCells``) while ``SW_FREE_CELLS``
is not zero, but never while it is above ``SW_SPARE_CELLS`` (apart from
cells that returned in the two cycles before the request, below). A frame
that starts in the spare is judged against its port's ``PORT_CELL_LIMIT``
like a request, with the counts after every grant of that cycle, and is
dropped as ``DropPortCells`` when the limit refuses it. The spare then stays
with the context.

A context keeps its spare until it starts a frame in it, until its port is
in soft reset, or until ``rst_n``. While ``SOFT_RESET`` of the port is set,
a context that holds a spare and has no first cell waiting gives the spare
back to the free list, and a spare kept during the soft reset (for a frame
that the reset aborts) is given back the same way. The cell is on
the free list before ``PORT_STATUS.IN_RESET`` reads 1. It stays counted in
``SW_FREE_CELLS`` throughout, and ``SW_SPARE_CELLS`` falls by one when it
reaches the free list.

The writer of a port context closes a frame, with its last beat written and
every cell of it answered, within the ingress close bound after its last
word. The last cell of a frame waits for at most three rounds of the 2N + 1
contexts (the held request, the end charge and the class charge), and a
last beat that opens a cell cannot be written before that cell is
answered, so its wait for the access wheel comes after those rounds. The
wheel wait is at most two wheels (2W cycles, where W is twice the port
count rounded up to a power of two), because the express context of the
port can take its slot first. The bound is therefore 2W + 3 (2N + 1) + 4
cycles. A frame that ends bad is never read, so the last beat of such a
frame is not written, and a run of runts takes no slot on the access wheel.
FRER's waits do not enter this bound, and no FRER bound depends on it,
because the wait of a kept record counts from the frame's last word.

The receiver can end a frame 4 receive words after the end of the frame
before it, when a runt of 5 bytes follows with no gap (Receive), and it can
do so again and again. Frames that end within their first four bytes or on
their Start or preamble word end sooner, down to one in every receive
word. The writer keeps the ends of its closing frames in a queue, in frame
order. Each frame holds one of the writer's four cell slots from its first
word until its last beat has been written or skipped, and after that only a
frame whose class charge is still waiting stays in the queue, because that
charge also holds back every later cell of the context. A new cell takes
any free slot, and the slots are answered in the order they were opened, so
a slot whose last beat waits for the wheel holds up no later frame. A port
context therefore keeps 5 closing ends. The CPU context waits for room and
keeps 2.

On a port context, a frame that ends bad within its first beat takes no
beat entry, and one that ends bad in its first word takes no cell and no
slot either. A frame whose header was shed and that ends bad within its
first beat, such as a runt, leaves no closing end when it needs no cell, or
when its only cell has been answered and every older frame has been
captured, because the cell then becomes the spare at once. Such a frame
also leaves no closing end when the request for its first cell has not
yet been presented to the cell manager. The request is given up, and the
frame holds no cell and no slot from then on. A request is presented from
the first cycle in which the writer asks the cell manager for it, and is
kept until it is answered. Only a shed frame whose request was presented
before its end therefore keeps a closing end and a cell slot until its
cell is answered, and it is the only one of its context at a time, because
the requests are presented in frame order. A shed frame that ends in the
cycle in which that cell is answered starts in it as the spare and keeps a
closing end for one more cycle. The drops of the shed frames that leave no
closing end are counted directly. Any other shed frame that holds no cell
once it has closed leaves the closing queue at its head without entering
the end queue.

Take a good frame G whose FRER end message and then its done message each
wait the full bound of Lanes and waits, followed by runts at the shortest
gap, which end before their headers are taken. G holds the head of the end
queue for its whole end stage. No runt behind it enters the end queue or
the decision queue. A runt that ends in its first word takes nothing but
its drop count. The first runt of 5 bytes or more behind G asks for a cell,
because G started in the spare or none was kept. When its request is
presented before its end, it keeps a closing end until the cell is
answered and the runt is captured. The cell then becomes the spare, and
every later runt starts in it, is answered at once and leaves no closing
end. Each runt that ends while the first one's request waits, up to three
rounds of the 2N + 1 contexts (above), has a request that was not
presented and leaves nothing. Runts therefore add at most one closing end
and one cell slot to those of the frames that carry a decision (and a
second closing end for a cycle), on every build and whatever the grant
wait and the bounds of Lanes and waits.

The end queue holds the frames that have closed, in frame order, up to the
one at the end stage. It is sized for the frames that carry a decision and
end behind G while G holds its head, because the frames behind G cannot
start their end stages before G has left. These are the frames whose header
was taken, good or bad, and the k-th of them ends at least
k x 20.46 - 5.56 cycles after G (Receive). G closes within the ingress
close bound C after its last word and then holds the head for at most

H = (2N + 1) + E + 4 + (4N + 1) + 2 + E + (2N + 1) + 8 = 8N + 2E + 17

cycles. The terms are the row write, the end message wait E (End or done
message wait of Lanes and waits), the verdict, the enqueue grant while each
other context asks at most once, admission, the done message wait, the
release grant, and one cycle for each of the eight steps. The frames that
close before G leaves ended within C + H cycles after G, so the end queue
holds 1 + floor((C + H + 5.56) / 20.46) frames, G included, with 20.46
standing for 8 x 2.56 / 1.001. The CPU context waits for
room and keeps 3. This figure does not count the wait for the decision of
a frame that is decided after its last word, the end charge and the meter
charge of the frame ahead, or an enqueue grant delayed by other contexts
asking more than once, which the specification does not bound (see the
end stage below).

The decisions of a context are kept in the order they arrive, which is the
order of the context's frames, and the frame at the head of the end queue
takes the oldest. A decision waits at most for the ended frames ahead of
it in the end queue and for the closing frames and the open frame, which
together hold at most 5 on a port context, so the writer keeps 5 decisions
more than its end queue holds (6 on the CPU context).

=====================  =========  ==========  ==========
Build                  3 ports    8 ports     16 ports
=====================  =========  ==========  ==========
Ingress close bound C  41 cycles  87 cycles   167 cycles
End stage hold H       105        177         337
Closing ends held      5          5           5
Ended frames held      8          14          25
Decisions held         13         19          30
Spare cells a context  1          1           1
=====================  =========  ==========  ==========

The requests of the contexts are granted one at a time, in an order that is
not specified. A request is judged with the counts after every grant made
before it, but cells that return to the free list in the two cycles before
a request may still be counted as held when it is judged.

At its end a good frame is enqueued to every port of its final mask in one
step. The end stage of a frame starts once the frame has closed, its
decision has arrived and the frames ahead of it in its context have left
the end stage. A frame whose decision came after its close is first charged
to its class through the cell requests (above). The stage then writes the
frame's row, which takes at most 2N + 1 cycles, and asks for the enqueue.
The requests of the contexts are granted round robin, and admission takes
the 2 cycles after the grant. A request that shares a class queue with the
one granted in the cycle before is held back for a cycle, and a later
context can be granted in that cycle, so a request can wait for more than
one grant of each other context. No latest time from a good frame's last
word to its enqueue is therefore given. A FRER
frame also waits until its end message is taken (End or done message wait
of Lanes and waits) and then 4 cycles for its verdict, and the frames
behind it in its context wait for its done message as well. A parked copy,
and every frame behind it, waits until the outcome of the accepted copy of
its number is final, which takes as long as that copy's own end stage after
its last word on the other path. When a second frame behind the parked copy
starts first, the parked copy is given up and the frames behind it go on
(Copies and records).

Each copy is admitted when its class queue holds fewer frames than
``QUEUE_LIMIT`` (at most 64), else it is dropped as ``DropQueueFull``. A
frame with no admitted copy is freed. When ``MAX_RESIDENCE`` is not 0, a copy
whose age at dequeue, (tick now - tick of its receive stamp) modulo 65,536,
is above ``MAX_RESIDENCE`` is dropped (``DropResidence``). The tick counts
up by one every ``TICK_DIV`` cycles from 0 after ``rst_n``.

Drop reasons
~~~~~~~~~~~~

Every dropped frame or copy is counted once, at the port named below, in
``DROP_r`` and in ``IRQ_DROP``. This includes a cut-through copy, which
holds no cells, when a soft reset of its egress port drops it. A frame that ends bad is counted as
``DropRxError`` whatever its header decided, unless its cause is
``DropSoftReset`` or ``DropShort``.

=========================  ======  =====================================  ================
Reason                     r       Cause                                  Counted at
=========================  ======  =====================================  ================
``DropRxError``            1       Frame ended bad                        ingress
``DropVlan``               2       VID 0xFFF or ingress filter            ingress
``DropNoDest``             3       Empty final mask                       ingress
``DropStreamGate``         4       Stream gate closed                     ingress
``DropMaxSdu``             5       Over the stream's max SDU              ingress
``DropMeter``              6       Red at the meter                       ingress
``DropFrerDuplicate``      7       FRER duplicate                         ingress
``DropFrerRogue``          8       FRER rogue                             ingress
``DropPortCells``          9       Port cell limit at the first cell      ingress
``DropClassCells``         10      Class reserve and shared pool          ingress
``DropQueueFull``          11      Class queue full                       egress
``DropResidence``          12      Older than the maximum residence       egress
``DropTruncated``          13      Refused a later cell                   ingress
``DropSoftReset``          14      Ingress or egress port in soft reset   that port
``DropShort``              15      Injected frame under 60 bytes          CPU port
=========================  ======  =====================================  ================

Egress scheduling
-----------------

Each port has one queue per class, served in FIFO order. A class is
eligible when its queue holds a frame, its gate is open and its head frame
fits before the gate closes. The eligible class with the highest number is
sent first. A class whose head does not fit does not block a lower class
that fits. The CPU port has no gates.

A head that fits in no window of its class's list stays at the head, and
every later frame of its class waits behind it. It can leave once a new
list gives it a window, and a soft reset of the port drops it with the
rest of the queue. While it waits, the queue of its class can fill, and
further copies of the class for the port are then refused
(``DropQueueFull``). On an idle port, a window that stays open for
400 ns + W + 25 ns from the cycle after the class opens is long enough for
a head of wire time W (second check of Guard band).

Guard band
~~~~~~~~~~

A frame fits when P + W + 25 ns is at or before the time its class's gate
next closes, where W is the frame's wire time after its edits and P is its
projected first byte. P is the latest of the time now plus the worst delay
from pick to wire (at most 32 cycles, 400 ns) and the end of the frame on
the wire plus its gap, and the port starts the frame no later than P, in
either context. The
25 ns margin covers 1,000 ppm of rate change over the longest frame. The
next frame is picked while the current one is still being sent, so back to
back frames run at line rate.

A frame picked but not yet started counts from its own P, and the end of
the line behind it is its P plus its wire time and gap, even while the
idle line could take a Start later than that P. Between two picks the end
of the line never moves later, except by a cut-through claim, during which
no express frame is picked (Cut-through). The P of each pick therefore
stays at or after the end of every frame picked before it, on every
build. A second frame can be picked before the first one starts only
where the scheduler picks further ahead of the end of the line than the
shortest span of 760 ns. That is the 16-port build, which picks up to
875 ns ahead, and not the 3- and 8-port builds (575 and 675 ns).

The time a class's gate next closes is taken from its gate engine, which
reports it for every open class as ``open_until``. A window is a stretch of
time in which a class stays open, on the timeline that the gates follow,
so it runs on across a cycle end and across the change time of a swap
when the class stays open there. From the cycle after a class opens in a
window of 601 ns or more, ``open_until`` is exactly the class's next close
whenever that close lies within 16,800 ns of the time, and at least
16,800 ns ahead otherwise. The 16,800 ns cover 400 ns from pick to wire,
the longest frame (16,328 ns) and the margin, so the fit of every head is
judged against its true close. In a window shorter than 601 ns, in which
no frame fits (the shortest W of 576 ns and the margin), ``open_until`` is
at least the end of the entry in which the class opened, or the change
time of a swap when that comes first, and it is exact when the window is
that one entry. In the cycle in which the class opens, ``open_until``
still holds a time at or before the time, so the class is not eligible in
that cycle. The bound is never later than the true close.

The engine reads its list ahead of the time with a walker. The walker
issues no read once the start of its next entry is 20,480 ns or more
ahead of the time, and it still takes the rows of the two reads that can
be in flight then. For every class the engine keeps the windows of 601 ns
or more that the walker has passed. A class that opens in a kept window
takes its close from there, and a class whose window is still open at the
walker is carried on by the walker. The rule above therefore holds in
every list, however often a class closes. When a swap's commit resolves
or a step applies, the engine drops every kept window and starts the
walker again from its next entry, which then carries every open class.
A bound that reaches past the change time of the resolved swap is first
cut back to it, and a step sets every bound to the engine's next event
on the new timeline.

A class can close once in every 101 ns, with a cycle time of 101 ns, an
entry of 100 ns that opens it and a last entry truncated to 1 ns. That is
203 closes in the 20,480 ns, which no queue of closes can hold, so the
engine keeps windows instead. At most 37 kept windows of a class lie
ahead of the time. This is an upper bound, counted as the window open at
the time, at most 34 more that close within the 20,480 ns (601 ns each
with at least 1 ns closed before it), and at most 2 that close beyond it
at the starts of the two rows in flight. Each class keeps 37, so no
window is dropped.

=========================  =========  =========  ==========
Build                      3 ports    8 ports    16 ports
=========================  =========  =========  ==========
Classes with a bound       2          8          4
Windows kept per class     37         37         37
Closes per class, at most  203        203        203
in 20,480 ns
=========================  =========  =========  ==========

The walker reads one entry in every cycle in which the list RAM is not
taken by the engine's trackers. It goes ahead of writes and reads of the
admin list, except that an admin access that has waited seven cycles for
it goes first. At the end of each cycle of the list it drops the rows
read ahead, and the row of entry 0 returns three cycles after the row of
the last entry. While it is 20,480 ns ahead it only keeps pace with the
time. After a swap's commit resolves or a step applies, the bound of a
class that is open lies at the end of the entries that the walker has
read until the walker is 16,800 ns ahead, short of the 16,800 ns but
never after the close. The walker gains the list time it reads less the
time that passes. On a list of 100 ns entries it reads seven entries in
every eight cycles and is 16,800 ns ahead after about 2.8 us. On a list of
two entries with a cycle time of 101 ns it needs four cycles for each
cycle of the list, and up to seven (87.5 ns) when the trackers take two
and software writes the admin list as fast as it can, so it is 16,800 ns
ahead at most about 110 us after the resolution or the step. For up to
110 us after a swap's commit resolves or a step applies, the second check
of Guard band is therefore not required to hold. This is listed on the
Known issues page.

While the express context of a port has nothing to read, its reader reads
ahead the frame table row and first beat of one head frame. It takes the
head of the first of these that exists:

* the highest express class that can go now (its gate open, its credit not
  negative and its head fitting before the close when read ahead),
* the highest express class that has a frame and whose gate opens at the
  next change of the port's gate list, when that change is less than
  16,328 ns (the longest span) ahead,
* the highest express class that has a frame.

A class that has just opened at that change keeps the read-ahead for one
more cycle, until the scheduler shows it able to go. On the 8- and 16-port
builds a pick of that frame reaches the wire within 15 cycles (187.5 ns),
and its P is taken with that delay. The first beat of the 3-port build holds only 16 bytes, too few for
the frame editor to start, so there P keeps the full delay from pick to
wire (23 cycles, 287.5 ns). A port with ``PREEMPT_EN``
set reads an express head ahead only while no preemptable frame is picked
or in progress.

In the same way, while no preemptable frame is picked or in progress on a
port with ``PREEMPT_EN`` set, its preemptable reader reads ahead the head
frame of the highest preemptable class that can go now (as above, with the
hold clear), else of the highest preemptable class that has a frame and
opens at the next change within 16,328 ns, or else of the highest
preemptable class that has a frame. On
the 8- and 16-port builds a pick of that frame reaches the wire within 17
cycles (212.5 ns), and its P is taken with that delay. The 3-port build
keeps the full delay for it, as for an express frame. A resend held by the
scheduler is read ahead in place of the head of its class, in either
context, and a class whose resend waits in a reader is not read ahead. The
express reader's row reads
go ahead of the preemptable reader's, so a read-ahead of the preemptable
head never delays an express pick. For verification this gives two checks:

* no byte of a frame is on the wire after its gate has closed,
* on an idle port, the head frame of the highest class that has one starts
  within 400 ns when it would fit with its first byte 400 ns from now.
  When an express frame is picked, or a cut-through copy is claimed,
  before a preemptable head has begun in the merge sublayer, that head
  starts by its bound of Preemption contexts instead, which that express
  frame or copy moves.
  The check is not required to hold in the 111 us after the end of a
  ``GCL_COMMIT`` access (1 us to its resolution and 110 us for the
  engine's walker) or in the 110 us after a step applies (see Guard band).

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

Every class of a port other than the CPU port has a credit-based shaper
(IEEE 802.1Qav). It is turned on by a non-zero ``IDLE_SLOPE`` s in the
class's ``CBS_SLOPE`` register, and the idle slope is then s / 65,536 of
the port rate of 1,000 Mb/s. A class whose shaper is on is eligible only
while its credit is 0 or more. A class whose shaper is off has no credit
and is never held back by it.

The credit is kept in units of 2^-20 byte. In every cycle the idle slope
adds exactly 25 s units (s x 1.5625 / 65,536 bytes, the class's share of
one 12.5 ns cycle), and the credit changes as follows:

==================================================  ==========================================
Condition in the cycle                              Credit
==================================================  ==========================================
Gate of the class closed                            held
Gate open, the class has a frame waiting            plus 25 s, but not above ``HI_CREDIT``
Gate open, nothing waiting, credit above 0          set to 0
Gate open, nothing waiting, credit below 0          plus 25 s, but not above 0
==================================================  ==========================================

A frame is waiting while the class's queue holds a frame, while the
scheduler or a reader holds a resend of the class (see Early end at a gate
close), and
in the five cycles after each pick of the class, while the queue presents
its next head. In the cycle a frame of the class is picked, the credit is
also charged with the frame's bytes on the wire plus 20 (eight bytes of
Start, preamble and delimiter and the 12-byte average gap), where the bytes
on the wire are the frame's length after its edits, FCS included, and at
least 64. A resend is charged again when it is picked again, because its
first attempt used the wire too, and so is a frame handed back unsent. A cut-through copy is charged when its port
is claimed for it, with the bytes it was judged with (its class's queue max
SDU and edits, FCS and preamble) plus 12, because its length is not known
before it ends. The credit is never below -2,048 bytes, which no single
charge reaches from 0. It is set to 0 by ``rst_n``, by the port's soft reset
and in the cycle after the class's ``IDLE_SLOPE`` changes. With preemption
on, each class is shaped in the context that sends it.

The long-run rate of a shaped class is the idle slope. You can check it with
the following bounds, where T is the length of an interval in ns at 12.5 ns
a cycle, s T / 524,288 is the idle slope's share of the interval in bytes,
and the bytes of a frame are its charge as above.

* In any interval, the bytes of the class's frames whose Start leaves in the
  interval are at most ``HI_CREDIT`` + s T / 524,288 + 8,192.
* In an interval in which the class always has a frame waiting with its gate
  open, the only other frames of the port are of lower classes of its
  context and ``HI_CREDIT`` is at least 4,096, they are at least
  s T / 524,288 - ``HI_CREDIT`` - 8,192.

The burst that a shaped class sends after it has waited with its gate open
while other traffic held the port is therefore bounded by ``HI_CREDIT``.

Preemption contexts
~~~~~~~~~~~~~~~~~~~

A merge-capable port with ``PREEMPT_EN`` set has two egress contexts. The
classes in ``EXPRESS_MASK`` are picked for the express context and the
other classes for the preemptable context. Each context picks by strict
priority among its own classes, as above. With ``PREEMPT_EN`` clear, on a
port that is not merge capable and on the CPU port, every class is picked
for the express context.

The guard band of each context uses its own projected first byte P:

* For an express frame, P is the latest of the time now plus 400 ns, the end
  of the express frames picked before it plus their gaps, and the end of the
  last preemptable mPacket that has begun in the merge sublayer plus its
  gap. An mPacket has begun once the merge sublayer has taken its first
  word, a first mPacket or a continuation alike, even while that word has
  not reached the wire. Its Start reaches the wire at most 17 cycles
  (212.5 ns) after it begins, and its end lies behind the words that
  earlier mPackets still have on their way. The mPacket runs on while the express
  frame is on its way, so its end is taken at its first allowed boundary
  once the worst delay from pick to wire has passed, or at the end of its
  frame when no allowed boundary is left by then. With no preemptable
  mPacket begun that end is the time the line is free. This also holds
  while ``PREEMPT_EN`` is clear and a preemptable frame started before the
  write is being finished.
* For a preemptable frame, P is the latest of the time now plus 400 ns and
  the end of every frame picked on the port, in either context, plus its
  gap.

A preemptable mPacket, a first mPacket or a continuation, begins in the
merge sublayer only while every express frame picked for the port, and
every cut-through copy claimed for it, has sent its Start, because the P
of such a frame or copy did not count the mPacket. The wait also ends when
the express frame is handed back, when the copy has not sent its Start
16,328 ns (the longest span) after its P, and when the port is put in soft
reset. In turn, no express frame is picked in the cycle in which a
preemptable mPacket begins in the merge sublayer, nor in the three cycles
after, and no copy is claimed by a decision in the four cycles after that
cycle. A decision in the cycle of the begin does not see it yet, so a copy
claimed then can wait behind the mPacket. Apart from that case, a
preemptable mPacket that cannot be split never delays an express frame or
a copy that was picked or claimed before it began.

A preemptable frame is picked only if all of it fits before its gate
closes, by the rule of Guard band. Its first mPacket sends its Start by a
bound that is the latest of the following:

* its P,
* when a hold lasts after the pick, the worst delay from pick to wire of
  Guard band after the hold's release,
* when the frame is picked while the preemptable frame before it is still
  in progress, the same delay after that frame has left the merge
  sublayer.

Each of these moves later by the span (wire time and gap) of every express
frame picked after the preemptable frame and before its Start, because an
express frame ready first goes first. In addition, the bound is at least
the P plus span of every express frame picked before the Start, whether
before or after the preemptable frame. An express frame picked after the
preemptable frame starts by its own P, which can lie up to the worst delay
from pick to wire after its pick and therefore past the moved bound. A
cut-through copy claimed before the Start counts in this wait as an express
frame picked in its claim cycle, with the end that it was claimed with,
which is its P plus W of condition 9 of Permission plus its gap. The
copy's delimiter word can leave up to five cycles (62.5 ns) after its P,
and W holds the eight bytes (64 ns) of its Start, preamble and delimiter,
so this end is not earlier than that of the copy. For an express frame
handed back before its Start, the bound is at least the end of the
line-busy time after the hand-back (see Early end at a gate close).

A later P takes the end of a picked preemptable frame from this bound, so
a hold, an express frame or a copy that delays the frame delays that P
too. Once the last picked preemptable frame has left the merge sublayer, a
later P takes its end from the words it still has on their way to the
wire, and when a frame leaves with another picked behind it, the end of
that other frame is taken from its own bound after the departure. Express
frames picked later can still suspend a preemptable frame.

The fit of a preemptable frame is judged only at its pick. A frame whose
Start an express frame or a copy delays until it no longer fits still
begins, and the gate rule ends it early before its close and sends it again
(see Early end at a gate close). When the remainder of a suspended
preemptable frame can no longer end before its gate closes, it is abandoned
in the same way.

No bound is given for the wait of a preemptable frame under express load.
While express frames are picked so that one is always picked and has not
sent its Start, no preemptable mPacket begins, even when the line idles
between the express frames, so a first mPacket can wait as long as such a
stream lasts. A suspended frame waits for its resume in the same way, as
it did before first mPackets were held.

The rules of ``PORT_PREEMPT``, of holds and of the read-ahead hold picks
back together, and each applies whatever the others allow. No preemptable
frame is picked while the port's gate engine holds preemptable traffic
(``GCL_GATE_STATE`` bit 16 set). While ``PREEMPT_EN`` is clear and a
preemptable frame picked before the write is unfinished, at most three
express frames are picked or cut through, as described in Frame
preemption. A head read ahead only shortens the delay from pick to wire
that P is taken with, and it is picked by the same rules as any other
head. With ``PREEMPT_EN`` set, neither reader reads ahead while a
preemptable frame is picked or in progress.

Early end at a gate close
~~~~~~~~~~~~~~~~~~~~~~~~~

The gate of a frame already on the wire can close before the frame ends when
a list swap is resolved less than one longest frame time ahead of its
change. An express frame whose end, projected from the bytes it still has to
send, is after the new close of its class's gate is then ended early at its
next word, which the wire shows as the early end of a frame (see Frame
preemption). The scheduler ends it when the close is less than 200 ns away,
so its last word leaves before the close. A close that is already nearer
when the gate status shows it ends the frame at once, and its last word
leaves no later than 400 ns after the cycle in which the gate status shows
it. A step waits for the line to be idle (see Time base), so it never ends a
frame early. A preemptable mPacket on the wire is ended early in the same
way, once its close is less than 200 ns away and the bytes that the
mPacket still has to send cannot end before it. These bytes include the
words already inside the merge sublayer and the MAC, and a continuation of
the same frame that has started behind the mPacket. While an express frame
waits they run to the mPacket's next allowed boundary. Otherwise they run
to the end of its frame, because a hold can be released before the
boundary. An mPacket whose last byte would pass the close therefore always
ends before it. One whose frame ends at least 25 ns before the close, with
no continuation started behind it, is never ended early. Both rules hold
while the time base runs up to 1,000 ppm off its nominal rate
(``ptp_adjust`` with ppb from -1,000,000 to 1,000,000). The mPackets of a
frame ended early that have not sent their Start are withdrawn (see Ending
a frame early). A suspended frame
is abandoned when its class's gate closes. A frame ended early is not
counted in ``TX_FRAMES``.

An express frame that has been picked but has not started is checked again
in the cycle before its Start, by the rule of Guard band with P the time of
its Start. When a swap has pulled its gate's close in since the pick and the
frame no longer fits, it is handed back unsent. No word of it is on the
wire, it is not counted in ``TX_FRAMES``, and it is held and sent again
like a frame ended early.

After a hand-back or an early end, the line counts as busy until the drop
of the ended frame has ended. While the drop after a hand-back lasts, the
scheduler projects the line free 26 cycles and 64 ns (389 ns) after the
hand-back, which covers the close bound, and while the drop after an early
end lasts, at the projected end of the frame ended early. No frame of the
context is picked while its reader has yet to close an ended frame, which
takes at most 12 cycles from the end, so the path of a frame picked after
the end to the wire starts behind the close. Every frame picked then or
later follows the rule of Guard band with that P, and it starts no later
than its P.

A frame ended early or handed back, and a preemptable frame whose remainder
is abandoned, keeps its cells. The scheduler holds it ahead of the head of
its class queue, one such frame per class, and picks it again whole,
without a second dequeue, when it is eligible by the same rules as the
head. Because the frame comes back without its edited length, it is
judged and charged as if its edits added 10 bytes.

A preemptable frame ended early, handed back or abandoned frees its
context once its drop has ended, within the close bound. Its resend is
judged from then rather than from the projected end of the first attempt,
with P as for any preemptable frame (see Preemption contexts): the end of
a preemptable frame picked behind the ended one still counts. On an idle
port the resend follows the second check of Guard band when its gate next
allows.

Each egress context keeps a frame from its pick until it settles. A frame
that ends whole settles at its end on the wire, and a frame ended early,
handed back or abandoned settles when the scheduler takes it back as a
resend. The scheduler takes a resend as soon as it holds none of that
class, one a cycle, the express context's first. A resend whose class
already has one held waits in its reader, and the resends of other classes
behind it are taken ahead of it. Of the resends of one class, the oldest is
always taken first. A held resend that is picked again and then ended or
handed back again is older than every resend of its class that was not
picked again, so it is taken ahead of them, and such resends are taken in
the order they ended. A held resend picked again that is ended or handed
back while an older one of its class waits in its reader, or is held after
being picked again and ended again, is taken as an ordinary resend.

The reader of a context keeps at most six frames: the frames being read,
the frames sent and waiting for their end, and the frames ended early
waiting for the scheduler to take them back. The resends that the scheduler
holds, one a class, are not counted, so a resend whose gate stays shut
holds back only its own class. Every pick needs a free place, a held
resend's too, except that a held resend is also picked into a full reader
when a younger resend of its class waits there. The reader then keeps seven
frames until the scheduler takes the younger resend into the freed place,
and its queue of resends has room for seven. No end of a frame is therefore
lost, and no frame ever waits for room in the middle of being sent, so the
transmitter never runs dry inside a frame. A context whose reader keeps six
resends, each behind a held resend of its class, picks only those held
resends until one of them is picked again.

No frame of a class is picked from its queue while the scheduler holds a
resend of the class or one waits in a reader, and a reader refuses every
pick from the cycle in which a cut end is reported until that frame has
joined its resends. A reader shows the class of a frame cut short from the
cycle after its end is reported when the frame is still being read, and
otherwise once the frames sent ahead of it have settled. An express frame
is handed back at its Start, in the same way as one that no longer fits,
while the scheduler holds a resend of its class or a reader shows one. A
held resend picked again is handed back this way only while a resend of its
class that was picked again before it and ended again waits in a reader or
is held by the scheduler, because the other resends of its class are
younger. An express frame of the class already
picked behind the ended one therefore leaves after the resend. Each resend
is picked when its own gate next allows, whatever the gates of the other
classes, and the frames of its class that were still queued at its end
leave after it.

A preemptable frame is held back by the same rule when the merge sublayer
takes its first word. The merge sublayer then refuses it, as one whose gate
is shut, while the scheduler holds a resend of its class or a reader shows
one. A held resend picked again is refused only while a resend of its class
that was picked again before it and ended again waits. A preemptable frame
picked behind a frame of its class that the merge sublayer refuses,
abandons or ends by the gate rule therefore leaves after that frame's
resend, also when its gate opens again before its first word is taken.

When the port is put in soft reset, the held resends and those waiting in
the readers are released with the frame being sent. Unlike that frame,
each is counted as ``DropSoftReset`` at the port (see Port soft reset).
``IN_RESET`` reads 1 only after they are released.

==========================================  =========================
Figure                                      Value, every build
==========================================  =========================
Close bound                                 26 cycles (325 ns)
Reader close after the end                  12 cycles at most
Line busy after a hand-back                 26 cycles and 64 ns
Frames kept per reader                      6, 7 while a held resend is
                                            picked into a full reader
Resends held by the scheduler per class     1
==========================================  =========================

For verification this gives two checks:

* when a swap moves the close of the frame on the wire to at least 400 ns
  ahead, that frame leaves its last word before the close, and it is
  received again whole, once, when its gate next allows,
* a step applies only while no frame is on the wire of any port, so no byte
  leaves under a gate that the step closes.

Cut-through
-----------

A copy in a cut-through class can leave its egress port while its frame is
still being received. The frame is stored as usual, and every copy that
cannot cut through is stored and forwarded from the buffer. A copy that cut
through is not enqueued.

Delay line
~~~~~~~~~~

Each express-capable ingress context feeds its frame words into a delay
line. These contexts are the receive context of every port that is not
merge capable and the express context of every merge-capable port. The CPU
port and the preemptable contexts have no delay line, because their words
can pause inside a frame, so their frames never cut through.

A word leaves the delay line exactly D cycles after the cycle in which it
entered, where D is ``SW_FWD.CT_DELAY``. A value below 2 acts as 2 and a
value above 64 acts as 64. Each line takes a new value of ``CT_DELAY`` only
after it has received no word for 64 cycles, so a change never splits a
frame. The reset value of ``CT_DELAY`` covers the longest header path of
the build, from the frame's first word in the delay line to the decision
at the egress port, with every express-capable context sending a header of
a cut-through class in the same cycle (see Latency budget). A smaller value
is allowed. Every copy whose decision reaches its egress port after its
start cycle is then stored.

Permission
~~~~~~~~~~

The decision for a frame judges each destination port q on its own. The
copy to q cuts through when all of the following hold in the cycle of the
decision:

1. The frame was received on an express-capable context of port 0 to N-1,
   it is not trapped and not dropped at classification, and q is not the
   CPU port.
2. The frame's class c is in ``SW_FWD.CT_MASK``.
3. The copy is not a parked FRER copy (see FRER).
4. Class c goes to the express context of q, so ``PREEMPT_EN`` of q is
   clear or c is in its ``EXPRESS_MASK``.
5. The queue max SDU of class c on q is not 0.
6. The class queue c of q is empty, q holds no frame of class c for
   sending again, its preemptable context holds no frame of class c, and
   no earlier frame of the same ingress context and class has a stored
   copy to q that is not yet enqueued (below).
7. No class above c on q is eligible (its queue holds a frame, its gate is
   open and, with a shaper, its credit is not negative).
8. The line of q is free at P, the copy's projected first byte (below):
   every express frame picked before the decision, every earlier
   cut-through copy and the last preemptable mPacket that has begun in the
   merge sublayer end with their gaps at or before P. The mPacket's end is
   taken as for the P of an express frame (see Preemption contexts). A
   preemptable frame picked but not begun does not count, because it waits
   for the copy's Start. The line also counts as busy in the four cycles
   after the cycle in which a preemptable mPacket begins, and while no
   further express frame may be picked after a write of ``PREEMPT_EN``
   (see Frame preemption).
9. The gate of class c is open, and P + W + 25 ns is at or before the time
   it next closes. W is the wire time, at 8 ns a byte, of the longest copy
   that the limits allow, with its Start, preamble and delimiter (below).
10. The decision reaches q before the frame's first word leaves its delay
    line, D cycles after it entered.

The longest copy holds the smaller of the queue max SDU and the stream's
max SDU (when that is not 0), up to 4 bytes more of the word that passes
that limit, the bytes that the copy's edits add and the FCS. A copy of
fewer than 64 bytes is padded to 64 (Contents and errors), and 8 bytes of
Start, preamble and delimiter go ahead of it. In condition 8 an earlier
cut-through copy ends at its own P + W until its last word has left for
the frame editor. After that it ends at the earlier of P + W and 384 ns
after its last word left, so the release of a copy never moves its end
later. A copy exactly at its limit can leave its last word less than
384 ns before P + W, and it then keeps P + W. W does not depend on the
number of ports, so the figures below hold on the 3-, 8- and 16-port
builds:

=========================  ==========  ===============  ========
Smaller limit, in bytes    Edits add   Bytes of W       W in ns
=========================  ==========  ===============  ========
1 to 56                    0           72               576
40                         6 (R-tag)   72               576
59                         0           75               600
1,518 (reset)              0           1,534            12,272
1,518                      10          1,544            12,352
=========================  ==========  ===============  ========

A copy therefore cuts through behind an earlier copy to q only when its P
is at least W and the gap after the earlier copy's P. Frames of 64 bytes
with no gap (Receive) come 19 receive words (608 ns) apart, less than the
shortest W of 576 ns and a gap of 96 ns, so such a frame is stored when the
frame ahead of it cut through to the same port.

While the copy to q is being judged, q picks no new stored express frame,
so a stored frame never collides with a cut-through copy. A copy that fails
any condition is stored and forwarded like any other and counted as
``CT_STORED`` at q.

Condition 6 keeps the frame order of a class and ingress context. A stored
copy to q counts against the later frames of its context from its frame's
decision until its enqueue is answered, admitted or not, or until the end
of its frame finds the frame dropped. It therefore also counts while the frame is still
received, while the writer closes it, while its end waits for the ends
ahead of it, its FRER verdict or a parked copy's outcome, and while it is
being enqueued. A stored copy of an earlier frame to another port, or of
another class, does not hold the copy back. Under a steady load a context
whose copy to q was stored stores its next frames of that class to q as
well, until the earlier copies have reached the queue.

Start time
~~~~~~~~~~

Let f be the cycle in which the frame's first word after the delimiter
word is taken on ``rx_valid``. The copy's start cycle is S = f + D + A,
where A is the wire time of the bytes that the copy's edits remove, at
8 ns a byte, rounded up to whole cycles of 12.5 ns:

=========================================  ====  ==========
Edits of the copy                          A     Bytes less
=========================================  ====  ==========
None, a tag pushed or rewritten, an R-tag  0     0
inserted
VLAN tag removed                           3     4
R-tag removed                              4     6
VLAN tag and R-tag removed                 7     10
=========================================  ====  ==========

The later start keeps a shortened copy from running ahead of its data. The
copy's delimiter word is sent in a transmit slot at or after cycle S and
no later than cycle S + 20. P, used above, is the time of cycle S + 15. A
port that is free by then sends the copy's Start word within the next
transmit slot and its delimiter word in the slot after, so the window
holds.

The target for a copy with its gate open and its egress port idle is at
most 1.0 us from the receive delimiter word to the transmit delimiter
word, with the reset value of ``CT_DELAY``, on every build and with any
edits. The README gives the measured figures. The port counts as idle for
the copy when its line is free at P, none of its class queues holds a
frame of class c or of an eligible class above c, and no earlier frame of
the copy's ingress context and class has a stored copy to it that is still
to be sent. A copy behind such a stored copy must leave after it
(condition 6), so it cannot meet the target whatever its own path. Under
a burst of one class at the shortest gap, a context whose copy to q was
stored stores its next frames of that class to q as well, and the target
applies again to the first copy decided after the stored copies have left
q and its line is free.

Whether a copy cuts through depends on the state of q in the cycle of the
decision, which falls between the frame's header event and the cycle in
which the frame's first word leaves its delay line. When a
frame of q ends, a gate of q changes, or a queue of q changes within
1.0 us of S, the outcome for that copy is free, and the reference model
may accept either.

Latency budget
~~~~~~~~~~~~~~

While ``CT_MASK`` is not 0, the header pipeline takes one header of an
express-capable context in every cycle, ahead of every other header,
because a stream can still give its frame a cut-through class after the
header is taken. Other headers, and every header while ``CT_MASK`` is 0,
are taken in every second cycle only. The table commands, learning and
aging use the cycles without a lookup.

A header waits in its parser from the frame's byte 17 (byte 21 behind both
a VLAN tag and an R-tag), or from its last word when the frame ends sooner.
When a frame ends bad before its header has been taken, the header is shed
in the cycle of the last word. A shed header reaches neither the lookups
nor the stream filter or FRER, the frame is not learned and gets no
decision, and its writer drops it at its end as ``DropRxError`` (or
``DropSoftReset``). A frame that ends bad before byte 17 therefore never
takes a cycle of the header pipeline. A frame that ends bad later takes one
only if its header is taken before its end. Frames whose header is taken,
good or bad, take at least 8 receive words each on a port, 20.46 cycles on
average (Receive), and 0.78 headers a cycle on 16 ports. The header of a
frame that ends good is kept until it is taken. The reset value of ``CT_DELAY`` is
the sum of the header path below, counted from the cycle in which the
frame's first word enters its delay line, with the N express-capable
contexts of the build each sending a header in the same cycle:

=====================================================  ===  ===  ===
Step, in cycles                                         3    8    16
=====================================================  ===  ===  ===
Header event after the first word, worst frame (VLAN    14   14   14
tag and R-tag, header complete with its sixth word,
5 words at 25 in 64 and the parser's register)
Wait for the header pipeline, one header a cycle,       2    7    15
the last of N
Grant to the permission's first stage (lookups and      14   14   14
result 4, stream filter 5, FRER 5)
Permission's two stages and the arming of the egress    3    3    3
port (condition 10)
Margin for a receive word one cycle late                1    1    1
Reset ``CT_DELAY`` (the build's ``ct_delay``)           34   39   47
=====================================================  ===  ===  ===

From the receive delimiter word to the transmit delimiter word, the rule of
Start time then bounds a copy that removes both its VLAN tag and its R-tag
as follows:

=====================================================  ======  ======  ======
Step, in cycles                                         3       8       16
=====================================================  ======  ======  ======
Delimiter word to the next word (f), two or three       3       3       3
cycles at 25 in 64
D, the reset ``CT_DELAY``                               34      39      47
A, 10 bytes removed                                     7       7       7
Start window, S to the transmit delimiter word          20      20      20
Bound                                                   64      69      77
Bound in ns                                             800     862.5   962.5
=====================================================  ======  ======  ======

The start window covers the switch's own path outside the delay line. A
word enters the line two receive words and one or two registers after it
was taken, which is 6 to 8 cycles after f. A word leaves the line into the
egress FIFO and the frame editor, and the MAC sends the Start and then the
delimiter word in its next two transmit slots, 7 to 10 cycles. The
delimiter word therefore leaves at S + 13 to S + 18, and a copy that
removes both tags at most 3 + 47 + 7 + 18 = 75 cycles (937.5 ns) after the
receive delimiter word on the 16-port build.

Contents and errors
~~~~~~~~~~~~~~~~~~~

A cut-through copy carries the same bytes as a stored copy of the frame to
q would, with the same edits and a new FCS. It ends with a stomped FCS in
the following cases, and its receiver sees it as ``RxFcs``:

* The frame ends bad at ingress for any error code. A frame that ends
  without a Terminate (``RxCode``) ends the copy at the same byte, padded
  to 64 bytes as in Frame edits, with a stomped FCS.
* The frame's received length without FCS is above the queue max SDU of c
  on q or above the stream's max SDU (when that is not 0). A frame exactly
  at the limit is not truncated. The copy ends with the received word of
  four bytes that holds the first byte past the smaller limit, so it
  carries at most 3 bytes beyond that byte, and a copy that is then
  shorter than 60 bytes is padded as in Frame edits.
* The ingress port is put in soft reset while the frame is received. The
  abort passes down the delay line, so the copy ends no more than D + 32
  cycles after the setting write takes effect.

A copy whose words do not arrive in time, which can only happen when a
receive port runs slower than the transmit port by more than 1,000 ppm or
its words stray further from their schedule than Receive allows,
ends with an Error word like any transmit underrun. A soft reset of q while it sends a cut-through copy ends the copy as for a
stored frame (see Port soft reset). A stomped copy is not sent again,
because it holds no cells. The stored copies of the frame to other ports
are handled as for any frame: a bad frame and a frame over its stream's
max SDU are dropped at its end, and a frame over the queue max SDU of q
only is stored to its other ports as usual. Every cell of the frame is
released when its last stored copy has been sent or dropped.

A cut-through copy takes no part in buffer admission, is not counted in
the class queues and is dropped at egress only by a soft reset of its port
(see Port soft reset). Its wire time is charged
to the shaper of its class like that of a stored frame.

Queue max SDU
~~~~~~~~~~~~~

Each port 0 to N-1 has a queue max SDU for each class in ``PORT_MAX_SDU``,
in bytes of the received frame without its FCS. It is used only for
cut-through in this release: stored copies are not checked against it.
Its reset value of 1,518 bytes lets every cut-through class carry tagged
frames of the usual size, and 0 turns cut-through off for that class on
that port.

FRER and cut-through
~~~~~~~~~~~~~~~~~~~~

A parked copy never cuts through. When any cut-through copy of an accepted
copy leaves with a good FCS, its sequence number is committed at once and
counted passed, whatever happens to the stored copies of the same frame
afterwards. A parked copy of that number is then discarded at its end, a
later copy of it is a duplicate, and the stored copies of the frame pass at
a good end without a second commit. A cut-through copy with a stomped FCS
commits nothing.

A cut-through copy that leaves with a good FCS reports its frame by
context, slot, sequence number and stream, and the commit carries all
four. Frames of other streams on one context can share the slot and the
number, but two pending frames of one stream cannot, because the second
copy of a number finds the first one's record at its header and is parked
or discarded, and a parked copy never cuts through. The four fields
therefore name exactly one pending frame, and the commit goes to that
frame's record, in the ring or aside, or to none. A commit whose frame has
no record left, because the record was released or the frame's done
message committed the number, commits nothing.

The stored frame usually ends before its cut-through copies leave. When it
ends good but is truncated or refused, or none of its stored copies is
admitted, and the number is not yet committed, its record is kept until 192
cycles after the frame's last word was received. The writer tells FRER in
the end message how many cycles have passed since that word (the field
``elapsed``, 9 bits, which stops at 511), so the wait does not depend on how
long the end took to reach FRER. FRER starts the wait when it takes the
end, with the 192 cycles less the count, and a record whose wait has run out
by the time its end or done message is executed is released there, like
that of a frame without cut-through copies. The first good cut-through copy
commits the number and releases the record. When no good copy comes, the
record is released when the wait runs out, without a commit, and a parked
copy of the number then passes at its good end. The release is held back
only while a commit of the record's own frame waits in the queue, at its
output or in the outcome lane, so a commit that arrived in time is never
overtaken, and commits of other frames never hold it. A copy of the number
from another path that arrives while the record is kept is parked and waits
for that outcome.

No cut-through copy can commit for two kinds of frame, and their records
are released at their end like that of a frame without cut-through copies.
A frame that ends bad at ingress, for any error code, ends every
cut-through copy with a stomped FCS (Cut-through, Contents and errors). A
frame longer than its stream's max SDU has every cut-through copy truncated
with a stomped FCS, because the limit of every copy is at most that max
SDU. The writer marks the end of such a frame with the bit ``over_sdu`` of
the end message, and FRER gives its record no wait, so a parked copy of its
number passes at its own good end without waiting. A soft reset of the
ingress port does not touch FRER: the records of its contexts, kept or in
flight, and its commits in the queue stay until their commit, end or
expiry, because a cut-through copy that left the delay line before the
reset can still commit.

A kept record no longer counts as in flight, so the next headers of the
context find records free. Only the express contexts of the ports cut
through, and each of them has six records for kept copies beyond its
records in flight (Copies and records).

The wait must cover the longest path from the frame's last word to the
commit queue. The count of ``elapsed`` starts in the cycle in which the
last word enters the delay line, and the steps below follow from there.
None of them depends on the load of the switch, and the path is the same on
every build. The table then adds the commit's own wait in the queue and its
execution, and the release of a record whose copies all failed.

=================================================  ======  ======  ======
Step, in cycles after the last word                 3       8       16
=================================================  ======  ======  ======
Delay line, the largest D (``CT_DELAY`` 64)         64      64      64
Egress FIFO, at most 8 words of a good copy, one    24      24      24
taken at least every 3 cycles
Tag pushed by the copy's edits, one transmit word   3       3       3
that takes no word from the FIFO
Egress register to the commit queue                 1       1       1
Path to the commit queue                            92      92      92
Second commit of a context in the queue (Lanes      32      64      96
and waits)
Taken to executed                                   3       3       3
Commit executed                                     127     159     191
Wait                                                192     192     192
Release of a record after its wait (Lanes and       3       9       25
waits)
Taken to executed                                   3       3       3
Record gone                                         198     204     220
=================================================  ======  ======  ======

A copy that removes tags starts later by its offset A (Start time), which
only fills the egress FIFO, and its padding to 64 bytes follows its last
word out of the FIFO, so neither lengthens the path. A good copy's commit
therefore executes before its record's wait runs out on every build, and
the hold of a release by a queued commit is only a backstop. The wait only
delays the release of a record whose copies all failed, and the record asks
for its release in the cycle the wait runs out.

Only frames that end good are kept, and a good frame is at least 64 bytes
long. Receive lets the Start of the next frame follow in the receive word
after the last word of a frame. The figures below assume less of the line,
that the Start can be taken in the cycle after the last word of a frame
and its delimiter word in the cycle after that. The last word of a 64-byte
frame comes at least 16 words of its schedule after its delimiter word, which is 16 x 2.56 / 1.001
- 1 = 39.92 cycles at 1,000 ppm and the one-cycle tolerance of Receive. The
last words of two good frames of one context are therefore at least 41.92
cycles apart, and seven of them span at least 6 x 41.92 = 251.52 cycles.
Seven records kept at once would need seven last words within the 220
cycles of one record's life on the 16-port build, so six records are always
enough, on every build, at any load and whatever the delay of the end
messages. The 31 cycles to spare cover the stages between the release of a
place and the end that takes it. The assertion ``aside_never_full`` of FRER
fails if a seventh is needed, and ``cut_within_wait`` fails if a good copy
reaches the commit queue after the wait of its own frame's record has run
out. Frames shorter than 64 bytes, which can come closer together, end bad
and are never kept.

The commit queue keeps the commits of each express context in frame order,
two at a time, and never replaces one. Reports of one frame from several
egress ports carry the same context, slot, number and stream, and a report
that matches a waiting commit in all four is merged into it. The good
copies of three frames of one context report at least 2 x 41.92 - 27 =
56.84 cycles apart from the first to the third (27 cycles are what the
egress FIFO and a pushed tag can add to one path), and the first of two
waiting commits is taken within 48 cycles on the 16-port build, so a third
report does not find two waiting. The assertion ``one_number_waits`` of the
commit queue fails if a report finds no room. A commit whose record is
released, committed, or has a commit in the outcome lane, and a commit of a
record from before a row write, is dropped from the queue without taking
an outcome cycle. The queue serves the contexts round robin.

Counts
~~~~~~

Each egress port counts its cut-through copies in ``CT_SENT``,
``CT_STOMPED``, ``CT_TRUNCATED`` and ``CT_STORED`` (see Port statistics).
A stomped copy is counted in ``CT_STOMPED`` whatever the cause, and a
truncated one in both ``CT_STOMPED`` and ``CT_TRUNCATED``.

Time base
---------

The time base keeps PTP seconds (48 bits) and nanoseconds (30 bits) with a
32-bit fraction and starts at 0 after ``rst_n``. Every cycle it adds the
increment of ``TB_INCR_NS`` and ``TB_INCR_FRAC``, carrying into the seconds
at 10^9 ns. The seconds count modulo 2^48. ``pps`` pulses in the first
cycle of each new seconds value, also one set by a step or load. A slew
moves the time by the signed ``TB_SLEW`` in shares of 1/256 ns per cycle on
top of the increment, so a slew of 100 ns or -100 ns takes 25,600 cycles. A
new slew replaces what is left of the last one. A step or a load is applied
in two phases: it stays pending (``STEP_BUSY``) while every gate engine
computes its position on the new timeline and every port finishes the
frames it has already picked, and the time and every engine change together
four cycles after the cycle in which all are ready. An engine is ready only
while no change of its list on the new timeline falls within the next
26 ns and no swap of its running list within the next 66 ns, so that
neither comes between the ready and the change. No port picks a frame
while a step is pending, so a step never finds a frame on the wire. A slew
or a rate change needs no such preparation. The tick used by aging, residence and FRER timers
counts clock cycles and does not follow steps.

Timestamps
~~~~~~~~~~

A frame received on port p that ends good, whose EtherType after the VLAN
tag and the R-tag (if any) is 0x88F7 and whose messageType (low four bits of the first PTP byte) is 0 to
3 pushes an entry into port p's receive FIFO. The entry holds its receive
stamp, its sequenceId (PTP header bytes 30 and 31, most significant first)
and its messageType. A frame injected with the capture bit pushes an entry
into the transmit FIFO of each port that sends it, with its transmit stamp,
and with the sequenceId and messageType read the same way, or zero for a
frame that is not a PTP message. Each FIFO holds ``ts_fifo_depth`` (4)
entries. An entry that finds its FIFO full is lost and sets ``OVERFLOW``.

Gate control lists
------------------

Each port has a gate engine for its class gates, and engine N drives the
stream gates. An engine has an operational list that runs and an admin list
that software writes. Without a committed list every gate is open and hold
is clear.

Running a list
~~~~~~~~~~~~~~

An operational list has n entries, a cycle time T and a change time S0,
the start of its first cycle. Cycle k starts at Sk = S0 + k T. Entry i
starts at Sk plus the sum of the intervals of entries 0 to i-1 and lasts
until the next entry starts or Sk+1, whichever is first. An entry that
would start at or after Sk+1 is skipped (the list is truncated), and the
last entry lasts until Sk+1 when the intervals add up to less than T (it is
stretched). While an entry lasts, the gates are its gate bits. SET_AND_HOLD
sets hold and SET_AND_RELEASE clears it, and SET leaves it. Each change
takes effect in the first cycle whose time is at or after its time, so it
is late by less than one cycle. This holds for every change, including the
one that ends a short remainder left by a truncating cycle end or by a
change time. An entry that starts and ends between the times of two
consecutive clock cycles is never shown, and its operation leaves hold
unchanged. Intervals and cycle times below 100 ns are not supported.
Cycle times above 2^29 ns (536,870,912 ns) are not supported either,
because the engine follows its list on the low 32 bits of the time. The
extension must be below the cycle time, and a commit of a larger one is
refused. A change time can lie up to 2^47 - 1 s ahead (see Commit and
swap). A list keeps its cycles across the wrap of the seconds from
2^48 - 1 s to 0 s, as if the seconds ran on.

Commit and swap
~~~~~~~~~~~~~~~

A commit copies the admin length, base, cycle time and extension of the
engine and resolves the change time S0. A base time that is still ahead
when the commit is resolved is used as it stands. A base time that has
passed is advanced by the smallest whole number of cycles that puts it at
or after the time of resolution plus 2,000 ns.

A base or change time b is judged against the time t by the difference of
their seconds, b minus t modulo 2^48, read as a signed 48-bit number. b has
passed when the difference is negative, or when it is zero and the
nanoseconds of b are at or below those of t. Otherwise b lies ahead. A base
up to 2^47 - 1 s ahead therefore counts as ahead, also across the wrap of
the seconds. With the time at 2^48 - 1 s, a base of 0 s lies ahead and is
used as it stands, so the list starts after the wrap. A base whose seconds
are 2^47 or more above those of the time lies behind it, across the wrap.
With the time at 0 s, a base of 2^48 - 1 s has passed by 1 s and is
advanced. The distance over which a passed base is advanced is taken the
same way, so it is at most 2^47 s.

The commit is resolved no earlier than the start of the ``GCL_COMMIT``
access and no later than 1 us after its end, so a test can expect the
following:

* a base at or after the end of the access plus 1 us is used as it stands,
* a base before the start of the access is advanced, S0 lies at or after
  the start of the access plus 2,000 ns and before the end of the access
  plus 3,000 ns plus T, and S0 differs from the base by a multiple of T.

The old list runs until S0 and is cut there. When S0 falls inside an old
cycle that started less than the commit's extension before S0, that old
cycle does not start, and the state at the end of the previous old cycle
is held from its end until S0 (its last entry is stretched). With no old
list the gates stay open until S0. In the first cycle at or after S0 the
banks are exchanged, the new list starts with entry 0 and the status
reports the swap. The admin bank then holds the old operational list, so
software writes a complete list before the next commit. A commit issued
while a step is pending is resolved after the step applies.

Step
~~~~

After a step or load each engine is where the running list would be on the
new timeline: cycle k = floor((t - S0) / T) and the entry of t - Sk within
it, with truncation, stretch and extension as above. The distance t - S0
is taken in the order of Commit and swap, so it lies within 2^47 s either
way, also after a load to a time far from S0. A backward step is
handled like a forward one, and no gate is forced closed. A pending change
time S0 is a PTP time and stays one across a step, so a step that puts the
time at or after S0 in that order swaps the lists in the step's cycle. A
swap that happens while a step is pending stands, so a backward step to
before S0 lands in a cycle of the new list with k below 0. A step never
applies in the cycle of a swap.

The guard band looks past a pending change time into the new list, so a swap
resolved at least one longest frame time (16.2 us) ahead never closes a gate
on a frame already picked. A frame on the wire when a nearer swap closes its
gate is ended early and sent again, as the section Egress scheduling
describes under Early end at a gate close. A step applies only once the
line of every port is idle.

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
cycles, except that a ``GCL_WRITE`` can wait up to 2,048 further ``clk``
cycles while its engine serves its own reads (its walker for at most seven
cycles of them), and a ``GCL_READ`` up to
4,096 further ``clk`` cycles while a step is pending. After ``rst_n`` a
``GCL_WRITE``, ``GCL_READ`` or ``GCL_COMMIT`` can also be held until its
engine has cleared its lists, at most 2 x GCL depth ``clk`` cycles after the
release (2,048 at depth 1,024). The design is timed for a ``pclk`` of at
most 50 MHz (20 ns).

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
0x8000 + 0x200 p   Port statistics of port p, p = 0 to N           0x200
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
0x0068  SW_SPARE_CELLS  RO      0x00000000  5:0 spare cells of the port contexts, counted
                                            in SW_FREE_CELLS (Buffer admission)
======  ==============  ======  ==========  ==================================================

=========  ============  ============
Build      SW_CELLS      SW_FWD
=========  ============  ============
Small      0x03C00020    0x00012200
Default    0x03000020    0x00012700
Large      0x03800020    0x00012F00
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
                                             1 STEP_DONE, a step or load was applied;
                                             2 FRER_LATENT, a latent error test failed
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
To read an admin entry back, select the engine and the entry and write 1
to ``GCL_READ``. The access completes when the engine has answered, with
the entry's gate bits in ``GCL_GATES``, its interval in ``GCL_INTERVAL``
and its operation in ``GCL_WRITE``, and ``GCL_INDEX`` then advances as
after a write. An entry never written reads as zero. After ``rst_n`` every
engine clears both banks of its list, one entry per ``clk`` cycle, which
takes 2 x GCL depth cycles. Until its clear ends, a ``GCL_WRITE``,
``GCL_READ`` or ``GCL_COMMIT`` of that engine is held with ``pready`` low
and then carried out. While a commit is pending, a read returns the
committed list, which the swap makes operational. Gate bit c of a port
engine is the gate of class c, and gate bit g of the stream gate engine is
stream gate g. A port engine keeps gate bits 0 to C-1 only; the others are
not stored and read as zero.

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
0x0214  GCL_READ      WO      0x00000000  0 read the entry into the window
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
0x2C    GCL_GATE_STATE   RO      see below   15:0 gate states now, 16 hold
======  ===============  ======  ==========  ================================================

``GCL_GATE_STATE`` resets with every gate of the engine open and hold
clear: 0x000000FF for a port engine of the default build, 0x00000003 on the
small build and 0x0000000F on the large build, and 0x0000FFFF for engine N.

A ``GCL_COMMIT`` write with bit 0 set ends with PSLVERR and commits nothing
when ``PENDING`` is set, when ``GCL_LEN`` is 0 or above the GCL depth,
when ``GCL_CYCLE`` is 0, or when ``GCL_EXT`` is at or above ``GCL_CYCLE``.
A commit sets ``PENDING`` and clears ``SWAPPED``.
The swap clears ``PENDING``, sets ``SWAPPED`` and ``ACTIVE``, stores the
swap time and sets bit e of ``IRQ_SWAP``. The swap time is the PTP time of
the clock cycle in which the swap takes effect, the first cycle at or after
the change time S0, so it lies up to one cycle after S0. After a step past
S0 it is the time of the step's cycle on the new timeline.

Ports
~~~~~

Port p has a block at 0x1000 + 0x200 p. The CPU port (p = N) has the
registers of ``gft_port_cfg_t`` that apply to it and its counters. Its
``PORT_LATENCY``, ``PORT_PREEMPT``, ``PORT_MAX_SDU``, shaper and timestamp
registers are unmapped, and so are the shaper registers of classes at or
above C. The fields of ``PORT_MAX_SDU`` for classes at or above C are
reserved.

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
0x040   CBS_SLOPE c      RW      0x00000000  16:0 IDLE_SLOPE of class c, c = 0 to C-1, at
                                             0x040 + 4c; a value above 65,536 is an error
0x060   CBS_HI_CREDIT c  RW      0x00001000  15:0 HI_CREDIT of class c in bytes, at
                                             0x060 + 4c
0x0E0   PORT_MAX_SDU0    RW      0x05EE05EE  10:0 queue max SDU of class 0, 26:16 of
                                             class 1, in bytes (see Cut-through)
0x0E4   PORT_MAX_SDU1    RW      0x05EE05EE  as PORT_MAX_SDU0, classes 2 and 3
0x0E8   PORT_MAX_SDU2    RW      0x05EE05EE  as PORT_MAX_SDU0, classes 4 and 5
0x0EC   PORT_MAX_SDU3    RW      0x05EE05EE  as PORT_MAX_SDU0, classes 6 and 7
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
2      TX_FRAMES            Frames sent complete with a good FCS
3      TX_OCTETS            Octets of the frames in TX_FRAMES, from destination
                            address to FCS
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
extracted frames. On the CPU port, octets exclude the metadata words and
the FCS. The section Drop
reasons says at which port each drop is counted.

A frame on port 0 to N-1 is counted as sent when its last word leaves the
port with a good FCS, so a preemptable frame counts once, at the end of its
last fragment. A frame ended early, or abandoned with its remainder, counts
only when it is sent again whole. A cut-through copy with a stomped FCS is
not counted.

Port statistics
~~~~~~~~~~~~~~~

Each port also has 64 statistics counters of 64 bits at 0x8000 + 0x200 p,
counter k with its low word at offset 8k (RC) and its high word at 8k + 4
(RO). They are cleared only by ``rst_n``, wrap at 2^64 and are read like
the counters above: the low-word read latches the high word of the same
counter. Counters not listed read zero. Lengths include the FCS, and a size
band b is one of 64, 65 to 127, 128 to 255, 256 to 511, 512 to 1,023, 1,024
to 1,518 and 1,519 to 2,000 bytes for b = 0 to 6.

=======  ====================  ===============================================
k        Name                  Counts
=======  ====================  ===============================================
0        RX_BCAST              Good frames to FF-FF-FF-FF-FF-FF
1        RX_MCAST              Good frames to any other group address
2        RX_UNDERSIZE          Frames ended with ``RxRunt`` and a right FCS
3        RX_FRAGMENTS          Frames ended with ``RxRunt`` and a wrong FCS
4        RX_LONG               Frames ended with ``RxOversize`` and a right FCS
5        RX_JABBER             Frames ended with ``RxOversize`` and a wrong FCS
8 + b    RX_BAND_b             Frames of band b that ended good or with
                               ``RxFcs``
16       TX_BCAST              Frames in TX_FRAMES to FF-FF-FF-FF-FF-FF
17       TX_MCAST              Frames in TX_FRAMES to any other group address
24 + b   TX_BAND_b             Frames in TX_FRAMES of band b
32 + c   TX_CLASS_c            Frames in TX_FRAMES of class c (c below C)
40       MM_TX_FRAGMENTS       Fragments sent (see Preemption counts)
41       MM_TX_HOLDS           Holds
42       MM_TX_ABANDONED       Abandoned remainders
44       MM_RX_FRAGMENTS       Fragments received
45       MM_RX_REASSEMBLED     Frames reassembled
46       MM_RX_DELIMITER       Delimiter errors
47       MM_RX_COUNT           Fragment count errors
48       MM_RX_LOST_END        Lost end errors
49       MM_RX_BAD_MPACKET     Bad mPacket errors
56       CT_SENT               Cut-through copies left with a good FCS
57       CT_STOMPED            Cut-through copies left with a stomped FCS
58       CT_TRUNCATED          Cut-through copies truncated at a max SDU
59       CT_STORED             Copies that met conditions 1 to 3 of
                               cut-through permission and were stored
=======  ====================  ===============================================

A frame counts in ``TX_CLASS_c`` for the class of the queue it was sent
from. A cut-through copy counts for the class its frame was given at
classification, which is the queue it would have taken when stored.

The receive counters count at the port's MAC, so the express and
preemptable frames of a merge-capable port add up, and a frame is counted
once however it ends later in the switch. The FCS of a frame over 2,000
bytes is checked over all its bytes. On the CPU port only RX_BCAST,
RX_MCAST, the bands and the transmit counters of whole frames count, with
the lengths the frames would have with an FCS.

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
  a length of 0 or above the depth, a cycle of 0, an extension at or above
  the cycle, a base ns of 10^9 or more.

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
  stream's recovery state. To run the latent error test as well, set bit
  43 (``LATENT_EN``), the paths in 46:44, the difference in 62:47, the
  period in 78:63 and the reset period in 94:79 of the same row, which
  puts them in ``TBL_DATA1`` to ``TBL_DATA2``. FRER answers ``ERR`` when
  ``LATENT_EN`` is set with paths outside 2 to 7. Bit 95 (``ROGUE_AHEAD``,
  bit 31 of ``TBL_DATA2``) set makes a number L or more ahead of the window
  rogue, as in IEEE 802.1CB (Recovery state). A row read returns the bit as
  written.

frer_stats(id)
  For c = 0 to 6 write ``TBL_CMD`` = (0x8000 + 8 id + c) << 16 | 0x40
  (TABLE 4, ``TblRead``), poll ``BUSY`` and read counter c from
  ``TBL_DATA0`` (bits 31:0) and ``TBL_DATA1`` (bits 63:32). The counters are
  passed, discarded, out of order, rogue, lost, resets and latent errors.
  Writing ``TblWrite`` at the same index clears one counter.

psfp_meter(id, cir_kbps, cbs, max_sdu)
  Read the stream filter row (TABLE 3, ``TblRead``, INDEX id), replace bits
  10:0 with max_sdu, 48:17 with cir_kbps, 72:49 with cbs and set bit 121
  (meter used), and write the row back with ``TblWrite``. The write fills
  both buckets. EIR and EBS keep the values the row had, which are 0 unless
  software wrote them, so the meter drops every frame that finds the
  committed bucket empty. For the example psfp_meter(id=17,
  cir_kbps=100000, cbs=3000, max_sdu=1500) the written row has bits 10:0 =
  1500, 48:17 = 100000, 72:49 = 3000 and bit 121 set, over the gate fields
  that were read. There is no error case beyond those of the table command.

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
  out as a step by the difference between the load registers and the time
  in the cycle in which the write of ``TB_CTRL`` takes effect. The time runs
  on while the load is pending, so once it is applied the time reads the
  load registers plus the time from that cycle to the apply.

ts_pop(port, direction)
  Read ``TS_RX_POP`` (or ``TS_TX_POP``) of the port. If ``VALID`` is set,
  read the seconds and nanoseconds registers that follow. If it is clear the
  FIFO was empty. Error: the CPU port or a port above N.

cbs_cfg(port, tc, idle_slope_kbps, hi_credit)
  Write ``CBS_HI_CREDIT`` of class tc = hi_credit and then ``CBS_SLOPE`` of
  class tc = (idle_slope_kbps x 65,536 + 500,000) / 1,000,000 in integer
  arithmetic, so 100,000 kb/s gives 6,554. An idle slope of 0 turns the
  shaper off. A change of the idle slope sets the credit to 0. Errors: the
  CPU port or a port above N, a class at or above C, an idle slope above
  1,000,000 kb/s.
ct_config(tc_mask, delay_cycles)
  Read ``SW_FWD``, replace bits 7:0 with tc_mask and bits 15:8 with
  delay_cycles, and write it back, so that ``LEARN_EN`` is kept. For
  ct_config(tc_mask=0x80, delay_cycles=48) with learning on the value is
  0x00013080. There is no error case. Each delay line takes the new delay
  after 64 cycles without a word.

ct_max_sdu(port, tc, bytes)
  Read ``PORT_MAX_SDU`` tc / 2 of the port, replace bits 10:0 (even tc) or
  26:16 (odd tc) with bytes, and write it back. For ct_max_sdu(port=2,
  tc=7, bytes=300) the register is at 0x14EC and its value from
  reset is 0x012C05EE. Error: the CPU port or a port above N.

preempt_cfg(port, express_tc_mask, min_frag)
  Write ``PORT_PREEMPT`` = express_tc_mask | 1 << 8 | code << 9 with code
  0, 1, 2, 3 for min_frag 64, 128, 192, 256. Error: a port that is not
  merge capable. The write applies to frames picked after it (see Frame
  preemption).

Resets
------

Each reset can be asserted alone. While the logic behind a port is in
reset, that port accepts no transfer: receive words are ignored,
``tx_valid`` is low, ``s_tready`` and ``m_tvalid`` are low, and APB accesses
end with PSLVERR.

===============  ===========================================================  ==============================
Reset            Effect                                                       Kept
===============  ===========================================================  ==============================
``rst_n``        Every register returns to its reset value. Counters, the     Nothing in the core
                 buffer, queues, timestamp FIFOs and learning queue are
                 emptied, the time returns to 0 and every gate engine loses
                 its lists. Both halves of the APB bridge are held in
                 reset. After the release every table is cleared by the
                 hardware, one row per cycle, and ``TBL_STATUS.BUSY`` reads
                 1 until the last table is clear (at most 5,000 cycles).
``presetn``      Both halves of the APB bridge are held in reset.             Every register, table, counter
                                                                              and frame, and the time
Soft reset of    The frames being received on the port end as errors,         The port's registers and
port p           frames that have ended finish their end stage, its queued    counters, the rest of the
                 copies are dropped, the spare cells of its contexts return   switch
                 to the free list (Buffer admission), and its MAC, contexts
                 and timestamp FIFOs are then held in reset (see below).
===============  ===========================================================  ==============================

APB across resets
~~~~~~~~~~~~~~~~~

Each reset is carried into the other clock domain and holds both halves of
the bridge. An access in progress when either reset is asserted ends with
PSLVERR and zero read data, and it is carried out at most once. After
``rst_n`` its effect is gone with the reset. After ``presetn`` alone,
whether its write took effect, or its read popped a FIFO or latched a
counter, is free, but it is carried out whole or not at all, never with
the address, data or byte enables of another access. The core half sees
``presetn`` through a synchronizer, so such an access can still reach the
registers up to four ``clk`` cycles after ``presetn`` is asserted.
Accesses during a reset end at once with PSLVERR. After either reset is released, accesses end with PSLVERR until both halves are
out of reset, which takes at most eight cycles of each clock, and the
first access after that completes normally. A table command issued before the tables are clear ends
with PSLVERR because ``BUSY`` is set.

Port soft reset
~~~~~~~~~~~~~~~

Setting ``SOFT_RESET`` of port p does the following in order. The port is
removed from every final mask and split mask. A frame being received on p
ends with ``RxAbort`` and is dropped (``DropSoftReset``). A frame being sent
on p ends in the next valid word, which holds Error in every lane, and
every copy queued for p is dropped (``DropSoftReset`` at p). The frame
being sent is not counted as a drop, and not in ``TX_FRAMES``. Copies
already picked behind it, whether or not they have reached the transmit
path, and frames held to be sent again after an early end count as queued
copies. So does a cut-through copy decided for p whose Start has not left
the wire, wherever it is between the decision and the MAC.

The frame being sent is the frame whose Start word has left the wire and
whose Terminate has not. For a preemptable frame this is the Start of its
first mPacket, the one with SMD-S, and the frame stays the frame being sent
while it is suspended. A frame whose first word has reached the MAC but
whose Start has not left is a queued copy. A frame whose last data word has
left but whose Terminate, in a word of its own, is replaced by the Error
word is the frame being sent, so it is counted nowhere. The rule is the
same on the 3-, 8- and 16-port builds.

The scheduler makes no pick in a cycle of the reset. A pick made before it
is in the transmit path and counts as a queued copy. Each resend that the
scheduler holds is handed back to its reader, one a cycle, and dropped
there. The drops of cut-through copies are counted one a cycle, the first
two cycles after the reset begins.

``PORT_STATUS.IN_RESET`` reads 1 once the frames of p have released their
cells: the frame being received has ended and been counted, no copy is
queued for p or held by its transmit path, the closing and end queues of
p's contexts have drained (below), the dropped cut-through copies have been
counted, and every released cell is back on the free list, the spares of
p's contexts among them. Copies of p's received frames that are queued for
other ports are not waited for. From then the port's MAC, contexts and
timestamp FIFOs are held in reset. Clearing
``SOFT_RESET`` releases them. ``IN_RESET`` then reads 0, the pacing count
and the deficit count restart at 0, and the receiver waits for the next
Start. The same applies to the CPU port, whose packet in extraction ends
with ``tlast`` on its next word. A word already offered with ``m_tvalid``
is sent unchanged, and the word after it carries ``tlast``. A packet whose
first word has not been offered on ``m_tvalid`` when the reset begins is a
queued copy, even when it has been picked, so each such packet is dropped
as ``DropSoftReset`` at port N. The rest of an
injected packet cut by the reset is dropped up to its ``tlast``.

From the setting write the receiver of p ignores every word, as with
``ENABLE`` at 0, so no frame starts on p until the release. Only the frames
still being received are aborted, which are the express frame and a
reassembly open on a merge-capable port (Frame preemption). Every frame of p
that ended before the write, good or bad, and still waits in a closing or
end queue of p's contexts goes through its end stage as it would without
the reset (Buffer admission). It waits for its decision if it has one, the
end message of a FRER frame is taken and answered with its verdict and its
done message is taken, and the frame is enqueued to its final mask or
dropped, and counted once. FRER therefore ends the records of these frames
with their own end and done messages, and a parked copy of their number on
another port is judged against that outcome.

The one exception is a parked copy of p that waits for the outcome of its
accepted copy. Its end is taken at once while ``SOFT_RESET`` is set, and it
is given up as when a second frame starts behind it (Copies and records).
It is discarded (``DropFrerDuplicate``), counted discarded if it ended
good, and the accepted copy keeps its role. The drain of p therefore never
waits for a frame on another port.

The drain takes at most the close of the last frame and one end stage for
each frame held, (D + 5) x H + C cycles, where D is the end queue depth, 5
the closing ends, and H and C are those of Buffer admission. This comes to
1,406, 3,450 and 10,277 cycles on the 3-, 8- and 16-port builds. The
figure does not count the waits that Buffer admission leaves unbounded (a
decision after the frame's last word, the end charge and the meter charge,
and an enqueue grant delayed by contexts that ask more than once).

Setting ``ENABLE`` to 0 makes the receiver ignore every word and removes
the port from final masks. Copies already queued are still sent. Every
port is disabled after ``rst_n``.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address
or resource, or says that the order is free.

======================================  =======================================================
Meeting                                 Outcome
======================================  =======================================================
Table command against a lookup of the   A lookup sees the entry either wholly before or wholly
same entry                              after the command, never a mix. Which one is free for
                                        a header classified while ``BUSY`` is set; a header
                                        classified after ``BUSY`` clears sees the new entry.
Learning against a CPU command on one   Both are complete read-modify-writes of the bucket, so
FDB entry                               the later sees the earlier. Pending learning requests
                                        are served before CPU commands, so a CPU add replaces
                                        a learned entry and a static entry is never learned
                                        over. A learning request queued while the command is
                                        busy can land before or after it.
Aging against learning or a CPU         Served one at a time on the same bucket, in the order
command                                 learning, aging, CPU. Each sees the last write.
Commit against a running list           The old list runs until the change time, and the swap
                                        changes every gate in one cycle. A second commit while
                                        one is pending ends with PSLVERR.
Entry write against a pending commit    Ends with PSLVERR.
Step against a pending commit           A commit written during a step is resolved after the
                                        step. A change time already resolved stays a PTP time.
Two member copies of one sequence       Headers are classified one at a time. Which copy is
number                                  accepted and which is parked is free, and the outcome
                                        (one copy delivered if any ends good and is admitted)
                                        is not.
FRER header against an outcome          The header sees every outcome taken in an earlier
operation of the same stream            cycle. In the same cycle the header comes first: a
                                        commit of its number makes it neither rogue nor a
                                        duplicate, the header is parked against the
                                        committing record and its copy is then discarded at
                                        its good end, counted discarded.
FRER header against a release of a      A release taken in the header's cycle comes first,
record of its number                    so the header finds no record for the number and is
                                        judged against the committed state alone.
Two FRER headers of one stream in       Taken in the order they come, the second seeing the
consecutive cycles                      first's record and sequence number, as if they were
                                        apart.
FRER row write against headers and      The write is an outcome operation. Headers before it
records of the stream                   see the old row, later ones the new. Records already
                                        made keep their roles, and their commits go against
                                        the new state (with take-any set, the first commit
                                        restarts the window at its number).
Cut-through commit against the frame's  Either can be taken first, and the outcome is the same
stored end                              (see FRER and cut-through).
Multicast copies against admission      All copies of one frame are judged in one step, each
                                        against its own queue. Cells are charged once per
                                        frame. Frames ending in the same cycle are enqueued
                                        one per cycle in an order that is free, and each sees
                                        the counts left by the one before.
Timestamp push against a pop            Both happen. A pop of an empty FIFO in the cycle of a
                                        push may return either.
Counter update against a counter read   A low-word read returns the value at that moment and
                                        latches the matching high word.
Interrupt set against its W1C           The bit stays set.
Meter color against a charge of the     The charge is seen when the earlier frame ended at
same stream                             least 5 us before the delimiter word of the later
                                        one. Closer than that, either order is possible
                                        (see Meters).
Charges of one stream                   Applied one at a time in the order the frames' ends
                                        are served, each after the last.
Soft reset against frames enqueued to   A copy enqueued before the reset takes effect is
the port                                dropped and counted. After that the port is in no mask.
Release against an allowed fragment     The mPacket ends there or runs on, as Hold and release
boundary                                says, and the frame arrives whole either way.
Two cut-through copies for one egress   Decisions are taken one at a time in header order. The
port                                    later one sees the earlier copy as holding the port for
                                        the wire time of its limits, or until 384 ns after its
                                        last word has left for the editor when that is sooner,
                                        and is stored unless it starts after that.
Cut-through decision against a stored   A pick made before the decision counts in the port's
pick on the same port                   free time. No express pick is made while a copy is
                                        judged, and a pick after the decision waits for the
                                        copy's end.
Write of ``CT_MASK`` or                 The decision uses the value in its own cycle.
``PORT_MAX_SDU`` against a decision
======================================  =======================================================

RAM access budget
-----------------

Each RAM is checked against its busiest use at 16 ports, with 64-byte
frames received on every port 19 receive words apart (0.33 frames per
cycle, Receive) and 5 million frames per second from the CPU (0.06 per
cycle), 0.39 headers per cycle in all. The ingress rate is at most 25
bytes, or 0.20 cells, per cycle. Frames leave at the transmit gap, so the
egress side sees at most 0.36 frames per cycle.

=======================  ==========  ==================================================  ==========
RAM                      Ports       Accesses per cycle at 16 ports                      Capacity
=======================  ==========  ==================================================  ==========
Packet memory            2 x 1 port  Wheel of 32 cycles: each port direction gets one    1 per bank
                                     access per bank, 0.0625 beats per cycle against a
                                     need of 0.035 (69-byte frames, 64-byte beats). A
                                     head read ahead uses its port's own read slot
Cell next pointers       1R 1W       Reads: allocation 0.39, traversal 0.26. Writes:      1 + 1
                                     link 0.20, free 0.36
Frame table              1R 1W       One write per frame 0.39, one read per copy sent     1 + 1
                                     0.36
Queue RAM, per port      1R 1W       Writes at most one enqueue per cycle, reads 0.02     1 + 1
FDB                      1 port      Lookup 0.39 in any cycle. Cycles without a lookup:   1
                                     learning (two accesses each), aging (two per
                                     bucket), CPU
VLAN table               1 port      Lookup 0.39, CPU in the rest                         1
Stream hash banks        2 x 1 port  Lookup 0.39 in both, CPU in the rest                 1 each
Stream filter            1 port      Lookup 0.39, CPU in the rest                         1
Meter state              1R 1W       Reads: color 0.39, charge 0.39, refresh sweep and    1 + 1
                                     row writes in the rest. Writes: charge 0.39,
                                     refresh sweep, row writes
FRER row                 1R 1W       Outcome lane: good ends 0.39 read, commits 0.39      1 + 1
                                     read and write, sweep and table in the rest
FRER state copy          1R 1W       Header lane read 0.39 (1 under runts), written       1 + 1
                                     with every write of the row
FRER header counts and   2 x 1R 1W   Header lane read and write 0.39 (1 under runts),     1 + 1
sequence numbers                     outcome lane read of the second copy                 each
GCL, per engine          1 port      Engine 0.125 at 100 ns intervals, 0.25 at cycles     1
                                     of 101 ns. Look-ahead walker as much, and all
                                     free cycles after a restart, ahead of CPU writes
                                     that have waited less than seven cycles
Counters                 1R 1W       Round-robin flush of flop accumulators, one row      1 + 1
                                     per cycle (read and write), software reads in
                                     place of a flush read
Delay line, per          1R 1W       One row written in every cycle, one read in every    1 + 1
express-capable context              cycle except at ``CT_DELAY`` 2, no spare access
=======================  ==========  ==================================================  ==========

.. include:: units.rst
