=============================
Ackee-PDC interface reference
=============================

Ackee-PDC concentrates the hits of one pixel-plane quadrant. Sixteen link front
ends align and check the pixel-chip links, parse their frames and form
clusters. A merger joins the sixteen cluster streams into one stream of at most
one cluster per cycle, which is translated to system coordinates, centroided and
written into a paged event store. Every crossing is sent to eight zone outputs
when its late-hit window closes, and again to the readout port when a level-1
accept names it. Every fault that the block detects sets a flag on the crossing
it affects and increments a counter, and every path recovers without a reset.

This document is what you need to drive, configure and check the block from its
ports. Numbers that a testbench needs are given once, in the section that owns
them. The shared localparams of the RTL (``rtl/include/ak_pdc_defs.vh``) and the
register header (``sw/ak_pdc_regs.h``) carry the same values.

.. contents::
   :local:
   :depth: 1

Clock, reset and initialization
===============================

The block has one clock, ``ak_clk``, specified at 450 MHz. Every port,
including APB, is synchronous to its rising edge. There is one clock domain, so
a reset of that domain is a reset of the whole block.

``ak_rst_n`` is active low. Its assertion is asynchronous and its release is
synchronized by two flip-flops of the reset synchronizer, so the internal reset
ends on the second rising edge at which ``ak_rst_n`` is sampled high. That edge
is called the release edge below. Reset clears every control register,
pointer, counter, queue and FIFO. Memory contents are not reset.

While the internal reset is asserted the block accepts nothing and drives:

============================== ==========================================
Output                         Value in reset
============================== ==========================================
``ak_zone_tvalid_o``           0
``ak_ro_tvalid_o``             0
``ak_pready_o``                0
``ak_pslverr_o``               0
``ak_busy_o``                  1
``ak_irq_o``                   0
data outputs                   0
============================== ==========================================

Link words, strobes and accepts that arrive in reset are ignored.

After the release edge the block runs the initialization sweep. It writes every
word of every SECDED-protected memory (the four store banks, the descriptor
table, both translator tables and the four mask banks) with zero data and valid
check bits, and it builds the four free lists. The memories are swept in
parallel, and the sweep takes 4,096 cycles (``AK_SWEEP_CYCLES``). Until it
ends, ``STATUS.READY`` reads 0, ``STATUS.BUSY`` reads 1, and:

* link words are discarded and counted (``SWEEP_DISCARDS``);
* strobes advance the crossing counter as usual, and ticks are issued;
* every accept is answered, in order, with an empty event flagged ``RESYNC``;
* an APB access to a register completes normally, in the cycle after the
  release edge at the earliest;
* an APB access to a table (translator, mask, hit map, descriptor) is held
  with ``ak_pready_o`` low until the sweep ends, and then completes. A table
  write made during the sweep is therefore never overwritten by it.

``ak_busy_o`` stays high until the sweep ends.

For the links, the sweep ends at the rising edge ``AK_SWEEP_CYCLES`` edges
after the release edge (edge 4,096 when the release edge is edge 0). The link
word sampled at that edge is the first one taken, and every link word sampled
after the release edge and before that edge is discarded and counted.
``STATUS.READY`` reads 0 before that edge and rises once the slowest memory
has finished its sweep, which can be a few cycles later, so time the first
link word from the release edge and not from ``STATUS.READY``.

Top-level ports
===============

The top is ``ak_pdc``.

============================ ====== ======= ===========================================================
Port                         Dir    Width   Function
============================ ====== ======= ===========================================================
``ak_clk``                   in     1       Core clock
``ak_rst_n``                 in     1       Asynchronous reset, active low
``ak_link_data_i``           in     16x32   Raw deserializer word of link ``l`` in bits ``[32l+31:32l]``
``ak_link_valid_i``          in     16      Word valid, one word per cycle per link at most
``ak_bx_strobe_i``           in     1       Crossing strobe, one cycle wide
``ak_bx_mark_i``             in     1       Marks the strobe in the same cycle as the marked crossing
``ak_l1a_valid_i``           in     1       Level-1 accept, one cycle wide
``ak_l1a_crossing_i``        in     10      Crossing id of the accept
``ak_busy_o``                out    1       Trigger busy
``ak_zone_tvalid_o``         out    8       Zone stream valid
``ak_zone_tready_i``         in     8       Zone stream ready
``ak_zone_tdata_o``          out    8x64    Zone ``z`` data in bits ``[64z+63:64z]``
``ak_zone_tlast_o``          out    8       Set on the end marker
``ak_ro_tvalid_o``           out    1       Readout stream valid
``ak_ro_tready_i``           in     1       Readout stream ready
``ak_ro_tdata_o``            out    64      Readout data
``ak_ro_tlast_o``            out    1       Set on the event trailer
``ak_psel_i``                in     1       APB4 select
``ak_penable_i``             in     1       APB4 enable
``ak_pwrite_i``              in     1       APB4 write
``ak_paddr_i``               in     16      APB4 byte address
``ak_pwdata_i``              in     32      APB4 write data
``ak_pstrb_i``               in     4       APB4 write strobes
``ak_pprot_i``               in     3       APB4 protection, ignored
``ak_prdata_o``              out    32      APB4 read data
``ak_pready_o``              out    1       APB4 ready
``ak_pslverr_o``             out    1       APB4 error
``ak_irq_o``                 out    1       Interrupt, level, active high
============================ ====== ======= ===========================================================

The links carry no backpressure. The zone and readout streams follow
AXI4-Stream: a beat moves in a cycle with both valid and ready high, and once
valid is high the beat and its TLAST hold until it moves.

Crossings
=========

The crossing counter counts strobes modulo 4,096. Its value is the current
crossing, and a strobe starts a new one. The external crossing id is the low 10
bits of a crossing number. The strobe period is set by the timing system, 12
cycles by default and from 8 to 64 cycles. The block does not need to know it.

The age of crossing ``n`` is ``(current - n) mod 4096``. Every rule below that
compares crossings compares ages, so the counter wraps freely.

After reset the counter is 0 and the release edge acts as the tick of crossing
0, so crossing 0 is open from the release edge and every completion pointer
starts at 4,095. A resync restart does the same at the marked strobe.

Two programmed figures govern a crossing's life (see `Registers`_):

* the late-hit window ``W``, from 1 to 30 crossings, default 8;
* the trigger latency ``L``, from ``W + 2`` to 1,000 crossings, default 1,000.

A crossing is open from the tick that starts it until it closes, at the latest
``W + 1`` crossings later (see `Window and close`_). It is held in the store
through age ``L`` and expires at age ``L + 1``.

Link framing
============

Bit order and alignment
-----------------------

A link is a serial stream cut by the deserializer into 32-bit raw words, with
the earliest bit in bit 31. A frame word may start at any of the 32 bit
offsets. At offset ``s`` the aligned word is
``({raw[k], raw[k+1]} >> (32 - s))[31:0]``, so offset 0 is the raw word itself.
Only cycles with ``ak_link_valid_i`` high carry raw words.

Word encodings
--------------

Every link word has one of the following forms. Bit 31 set marks a fixed-format
single hit, and every other word has bit 31 clear and a kind in bits
``[31:28]``.

============== ======== ==============================================================================
Word           Kind     Fields
============== ======== ==============================================================================
Idle           ``0x0``  the whole word is ``0x0000_0000``
Sync           ``0x5``  the whole word is ``0x5A3C_96E1``
Context        ``0x6``  time stamp ``[27:20]``, device ``[19:14]``, zero ``[13:0]``
Marker         ``0x7``  zero ``[27:24]``, time stamp ``[23:16]``, CRC ``[15:0]``
Context hit    ``0x1``  column ``[27:23]``, row ``[22:15]``, pulse height ``[14:11]``, zero ``[10:0]``
Context group  ``0x2``  column ``[27:23]``, group ``[22:17]``, zero ``[16]``, pulse heights ``[15:0]``
Fixed TD       ``0x3``  time stamp ``[27:20]``, device ``[19:14]``, zero ``[13:0]``
Fixed hit      bit 31   time stamp ``[30:23]``, device ``[22:17]``, column ``[16:12]``, row ``[11:4]``,
                        pulse height ``[3:0]``
============== ======== ==============================================================================

A group word carries the four pulse heights of rows ``4g`` to ``4g + 3`` of one
column, row ``4g + i`` in bits ``[15 - 4i : 12 - 4i]``. A pulse height of zero
in a group word means that the pixel was not hit. Kinds ``0x4`` and ``0x8`` to
``0xF`` with bit 31 clear are unknown.

Frames
------

Every crossing, an enabled link sends exactly one frame: a sync word, a body of
zero to 62 words (``AK_FRAME_BODY_MAX``), and a marker. A frame is contiguous,
so every word from its sync word to its marker is a frame word, and idle words
may appear only between frames. The marker carries the time stamp of the
crossing that the chip has finished, and it is a statement of progress: the
link has sent every hit whose time stamp is at or before the marker's. Hits in
a frame may therefore belong to the marker's crossing or to earlier ones. The
frame for crossing ``n`` begins after strobe ``n + 1``.

The body depends on the link's format and hit mode (``LINK_FORMAT`` and
``HIT_MODE``):

============ ============= ==================================================================
Format       Hit mode      Body
============ ============= ==================================================================
context      single        context words, each followed by context hits
context      group         context words, each followed by context groups
fixed        single        fixed hits
fixed        group         pairs of a fixed TD word and the context group that it applies to
============ ============= ==================================================================

A context word applies to every hit after it up to the next context word or the
end of the frame.

The frame CRC is CRC-16/IBM-3740 (polynomial ``0x1021``, initial value
``0xFFFF``, no reflection, no final XOR). It covers the sync word, every body
word and bits ``[31:16]`` of the marker, most significant bit first, and it is
carried in marker bits ``[15:0]``. For a frame of the sync word and a bare
marker with time stamp ``0x00`` the CRC is the CRC of the 48 bits
``0x5A3C_96E1_7000``.

Link receiver
=============

Each of the sixteen receivers (``ak_lrx``) has three states.

Hunt
   The receiver searches all 32 offsets of every pair of consecutive raw
   words for the sync word. On a match it takes that offset and enters Check.
Check
   The receiver takes the frame that starts with the matched sync word. If its
   marker arrives with a good CRC, the receiver enters Locked and the frame is
   delivered. Any other end of the frame returns it to Hunt, and the frame is
   discarded without a token or a count.
Locked
   The receiver extracts aligned words at the locked offset. Between frames
   it expects idle or sync words.

In Locked the receiver declares lost alignment and returns to Hunt when:

* a word other than idle or sync arrives between frames;
* two frames in a row fail their CRC;
* a frame body exceeds 62 words (the cause is then frame too long);
* the search finds the sync word at another offset while the word at the
  locked offset is not the sync word. The receiver then checks the frame of
  that sync word at its offset at once, so a slip costs no more than the
  frames it corrupts. In Check the same event drops the frame without a token.

Note that the sync pattern can appear by chance across two data words, about
31 times in 2^32 word pairs. Such a match costs a frame and is flagged.

A receiver relocks on the first sync word, at any offset, whose frame closes
with a good CRC, so it is locked again at the marker of that frame. If a frame
starts cleanly after the loss, that is within the next frame, which ends
within 3 crossings of its sync word for frames that fit the period.

A sync word inside a frame ends that frame as a CRC error and starts a new
frame. This is what limits the damage of a corrupted marker to one frame. When
that frame is the second in a row to fail, the receiver returns to Hunt and
enters Check on the same sync word at once.

Frame FIFO
----------

Each receiver has a 64-word frame FIFO with commit and rollback. Body words and
the marker are written as they arrive, and the sync word is not written. A
frame becomes visible to the parser only when its marker shows a good CRC, and
a bad frame is rolled back and replaced by one error token. A token carries the
cause bits of the table below. A frame that finds the FIFO full, because the
merger is holding the link back, is rolled back with cause overflow, and the
receiver discards the rest of it up to its marker. The FIFO always keeps room
for a token. When two errors happen before the first token can be written,
their causes are merged into one token.

=================== ===== ================================================
Token cause         Bit   Raised when
=================== ===== ================================================
CRC                 0     the marker's CRC differs, or a sync word arrives
                          inside the frame
lost alignment      1     the receiver returns to Hunt
overflow            2     the FIFO filled during the frame
frame too long      3     the body exceeded 62 words (with lost alignment)
=================== ===== ================================================

Each receiver counts, in 32-bit saturating counters: raw words received, good
frames, CRC errors, losses of alignment, overflows and frames too long (see
`Per-link counters`_).

A disabled link (``LINK_ENABLE`` bit clear) is held in Hunt with an empty FIFO
and sends nothing downstream. Items that the parser has already taken from the
FIFO still pass, but the disable takes the link out of the progress and the
incomplete mask at once (see `Merger`_). A crossing can therefore close before
hits of the link committed shortly before the disable reach the writer, and
those hits are late. A frame whose marker is still being checked when its link
is disabled is discarded without a count.

Parser
======

Each parser (``ak_prs``) decodes the committed frames of its link in the
link's format and hit mode.

Time-stamp extension
--------------------

The receiver stores with every word the crossing in which it wrote the word
into its frame FIFO. An 8-bit time stamp is extended to the latest crossing,
not after that one, whose low 8 bits match it, so a word keeps its crossing
however long it waits in the FIFO. The age of a crossing ``c`` is the current
crossing minus ``c``, taken modulo 4,096. It is 0 to 255 for a word that has
not waited, and larger for a link whose frames wait.

Expected crossing
-----------------

The parser keeps, per link, the expected crossing ``e``: the crossing that the
link's next marker should name. It is unknown after reset, after a resync and
when the link is enabled, and the parser is then in adopt mode. A receiver
token sets the pending state, which records the token's causes.

A good marker ``m`` is handled as follows.

==================================== ===============================================================
Case                                 Action
==================================== ===============================================================
adopt mode, age of ``m`` 1 to 32     frame end ``m``, ``e = m + 1``, leave adopt mode
adopt mode, other age                time-stamp error counted, no crossing flagged, adopt mode kept
``m = e``                            frame end ``m``, ``e = m + 1``, clear pending
pending, ``m - e`` in 1 to 2,047     range token ``[e, m - 1]`` with the pending causes, then frame
                                     end ``m``, ``e = m + 1``, clear pending
pending, ``e`` stale                 range token ``[m - 32, m - 1]`` with the pending causes, then
                                     frame end ``m``, ``e = m + 1``, clear pending
any other marker                     error tokens with cause time stamp on ``m`` (if its age is 1 to
                                     32) and on ``e``, frame end ``e``, ``e = e + 1``, clear pending
==================================== ===============================================================

Outside adopt mode every row also needs the age of ``m`` to be at least 1, and
a marker of age 0 falls to the last row. There is no upper bound, because a
link whose frames wait in its frame FIFO delivers markers of any age, and the
window already flags its crossings as late or incomplete. A bound would keep
such a link in the last row, and the tokens of every frame would slow it
further, so it could never catch up. The ``m - e`` bound of the range row is
half the crossing range for the same reason, so that a link that has lost a
long run of frames while it was behind resumes at its next good marker.

The second range row takes a link that has lost more than 2,047 frames in a
row. Its ``e`` is then more than half the crossing range old, where ``m - e``
no longer tells a loss from a slip backward and the units after the parser
could not tell a range that long from a backward one. The range therefore
covers only the 32 crossings before ``m``. Every older crossing has already
closed with the link's incomplete flag, because the link's completion pointer
had not reached it. Neither range row counts a time-stamp error.

In the pending state ``e`` becomes stale when its age reaches 2,048, and it
stays stale until the pending state ends, even after its age wraps past 4,095.
In the first cycle of that age a marker takes the row only if its own age is
below that of ``e``, and from the next cycle on any marker does. The stale
state is kept because the age alone is seen modulo 4,096. A loss that falls
short of a multiple of 4,096 frames by less than the age of the next marker
would otherwise leave ``e`` younger than ``m``, like a slip backward, and keep
the link in the last row. A slip backward without a long loss leaves ``e`` fresh
and still falls to the last row. A loss of 4,096 frames or more whose
remainder is 0 or 1 to 2,047 takes the ``m = e`` or the first range row.

The last row is a link whose time stamps have slipped. Because ``e`` advances
by one per frame and is reloaded only in adopt mode or by a range, a lasting
slip flags the reported and the expected crossing of every frame until a
resync, until the link is disabled and enabled again, or until a frame loss is
followed by a marker ahead of ``e``.

Note that a slip that coincides with a frame loss is taken as the loss, so it
is flagged only once. A chip that skips a frame without a receiver error is
indistinguishable from a slip and is flagged in the same way until it is
adopted again. A link whose markers stay ahead of the current crossing is never
adopted, so every frame counts a time-stamp error and its crossings close
incomplete.

Hits
----

Every hit is extended to its crossing ``h``. With neither adopt mode nor the
pending state, a hit is out of range when ``e - h``, taken modulo 4,096 as a
signed number, is below 0 or above 31. In adopt mode, where the frame's own
crossing is not known yet, a hit is out of range when the age of ``h`` is 0 or
above 32. In the pending state the frame's crossing is ``e`` or later, so a hit
is out of range when the age of ``h`` is 0 or, while ``e`` is not stale (see
`Expected crossing`_), ``e - h``, taken as above, is above 31. An out-of-range hit is dropped
and raises an error token with cause time stamp on ``e`` (on no crossing in
adopt mode).

Malformed sequences
-------------------

A word that breaks the frame's format is counted as malformed and raises an
error token with cause malformed on ``e``. In adopt mode it is counted but sends
no token, so the open cluster is not cut. The cases are:

* an idle, sync, or unknown kind in a body;
* in the context format, a hit before the first context word, a fixed hit or a
  fixed TD word;
* in the fixed format, a context word, a context hit, or a group that does not
  follow a fixed TD word (group mode);
* in single mode a group word or a fixed TD word, and in group mode a single
  hit;
* a nonzero field that must be zero.

In the context format the parser then drops words up to the next context word
or the end of the frame. A context word with a nonzero zero field met while
dropping is counted, and the drop goes on. In the fixed format each hit stands
alone, so only the word (or the TD and group pair) is dropped. In fixed group
mode a TD word that is not followed by a group is malformed and counted, unless
the word after it is counted itself, so the pair counts once. A TD word with a
nonzero zero field is counted, and the group after it is dropped without a
count.

Tokens
------

The parser sends its clusterizer, in frame order, the pixel hits and these
tokens:

============ ============================================ ======================================
Token        Fields                                       Meaning
============ ============================================ ======================================
frame end    crossing                                     the link is complete through it
error        crossing (first = last), cause flags          flag the crossing, no progress
range        first and last crossing, cause flags         flag the range, complete through last
============ ============================================ ======================================

A receiver token becomes an error token on ``e`` with the matching crossing
flag (CRC, lost alignment, or overflow for both overflow and frame too long).
Range tokens carry the same flags. In the pending state ``e`` does not move, so
a receiver token whose flags are all pending already sends nothing. Note that
a link held back by the merger loses a frame every crossing, and its receiver
writes one token per lost frame. A token for each would exceed what the
merger passes, and the link's frame FIFO would then hold nothing but tokens
and never drain. Per-link counters count malformed sequences
and time-stamp errors.

Clusterizer and noisy-pixel mask
================================

The noisy-pixel mask is applied to every pixel hit before clustering. It holds
one bit per pixel (64 devices, 32 columns, 256 rows) in four SECDED-protected
banks of 2,048 words of 64 bits. Mask word ``{device[5:2], column, row[7:6]}``
of bank ``device[1:0]`` holds rows ``row[7:6] * 64`` to ``+63`` in bits
``row[5:0]``. A set bit removes the pixel. A mask word with an uncorrectable
error removes nothing and flags the hit's cluster uncorrectable, and a
corrected one flags it corrected. Masked hits are counted (``MASKED_HITS``).

Every pixel hit and every group word is a pixel item of its link, a hit that
the mask removes and a group word with no nonzero pulse height included. A
pixel item reuses the mask read of its link's previous pixel item when both lie
in one mask word and no mask word has been written since that read. Every other
one reads its word, and each read counts its ECC result once. A mask word is
written by a table write (table 2, see `Tables`_) and by a scrub write-back, and
a write of any word ends the reuse on every link. The reuse carries on across
clusters, frames, tokens, crossings, resyncs and link disables, and ends at a
reset. Every cluster that
uses a word carries the corrected or uncorrectable flag of the read it uses, so
a word that turns erroneous after that read flags no cluster until it is read
again.

Single mode
   A pixel hit joins the open cluster when time stamp, device and column match,
   and its row is the next row after the cluster's last. Otherwise the open
   cluster closes and the hit opens a new one. A cluster closes as soon as it
   holds four hits, so a later token never cuts it.
Group mode
   Each group word is one cluster of first row ``4g``. Masked pixels are set to
   zero. A group left with no nonzero pulse height is dropped.

The open cluster also closes at the end of its frame and at an error token. A
cluster closed by an error token is marked cut. A cluster that continues in
the next frame is sent as two clusters, neither marked cut. Receiver tokens
arrive between frames, after the frame end has closed the open cluster, so
only parser tokens cut a cluster. When the continuation of a cluster is in a
frame lost to a CRC error, only its first part is stored, and the crossings of
the lost frame are flagged.

A cluster record (``AK_CLU_*``, 58 bits) holds the crossing, device, column,
first row, four pulse heights (the first row's in the lowest slot, unused slots
zero), a hit mask with bit ``i`` set where slot ``i`` holds a hit, the cut,
corrected and uncorrectable flags, and the link. In group mode the hit mask is
the set of nonzero pulse heights.

Tokens pass through the clusterizer behind the clusters of their link.

Merger
======

The merger (``ak_mrg``) takes one record per cycle from sixteen per-link
queues. It grants the valid head whose crossing is oldest relative to the
current crossing, with round robin among heads of equal age, so a lagging link
is drained first. Among heads whose age is equal no link waits more than 15
grants. Backpressure from the merger stops the clusterizer and parser of a
link and then fills its frame FIFO.

Tokens take no output slot, but they pass through the selection pipeline in
their link's order, behind that link's clusters. The merger keeps a completion
pointer per link, the newest crossing through which the link is complete. A
frame-end token sets it to its crossing and a range token to its last
crossing, in both cases only forward. An error token leaves it. The pointers
change at the stage where ticks are inserted, so a pointer never runs ahead of
a cluster still in the pipeline. At link enable and at the resync restart a
link's pointer is set to the crossing before the current one.

The output beat carries a cluster and three side bands:

Tick
   At every strobe the merger inserts a tick with the new crossing number
   ``c`` and the incomplete mask: the enabled links whose pointer has not
   reached ``c - W - 1``, the crossing that the tick closes at the latest.
   Ticks travel in order with the clusters, so every unit after the merger
   sees exactly the clusters granted before the tick. A stalled tick is held,
   never lost, and no cluster of crossing ``c`` passes the tick ``c``.
   At the resync restart the ticks still waiting from before the marked
   strobe go out first, with no mask, and tick 0 follows them with a restart
   flag. Every cluster waits behind those old ticks. The writer starts the
   new run at the flagged tick, because an old tick of crossing 0 can come
   ahead of it.
Progress
   The oldest pointer over the enabled links, but never older than the newest
   tick that has gone out less 33 and never newer than that tick, sent
   whenever it advances. A crossing 31 or more older than a tick that has gone
   out has closed under any window, so the bound claims nothing that the
   writer still holds open, and the writer's copy of the progress never falls
   far behind its current crossing.
Token
   An error or range token (first, last, cause flags, link), sent to the
   writer so that it flags the crossings named. A beat with a tick or a
   repeated tick carries no token. A token that waited in such a beat takes
   the next beat, in which ticks and repeated ticks wait, so a tick waits at
   most one beat for each tick ahead of it.

Long stalls
-----------

While the writer holds the stream, ticks wait in the merger and the heads of
the link queues wait with them. The merger compares every completion pointer
with the crossing of the waiting tick in a count as wide as the tick count, so
the incomplete mask is exact however long the ticks wait, and a pointer moves
only at a frame end or range token of its link.

A link head is dropped when its age reaches 1,984 crossings, whatever it
holds, and so is a granted cluster that waits that long for the output. A
dropped cluster is counted in ``LATE_HITS`` and sets no late flag, and a
dropped frame end, error token or range token moves no pointer and sets no
cause flag. The link is then incomplete for every crossing up to the newest
one that it has dropped: a tick that closes such a crossing has the link in its
mask, and the progress does not reach it before it has closed. A frame end or
range token that would move the pointer past that crossing ``D`` waits at the
head until tick ``D + 31`` has gone out, which closes ``D`` under any window.
When ``D`` turns 2,048 crossings old before that, the frame end waits instead
until the newest tick that has gone out is at most 2,017 crossings old.
Because every word behind a head is younger than the head, to within the 32
crossings that a frame's hits can precede its marker, nothing in a link's
receiver, parser, clusterizer or queue is ever half the crossing range old.
The beat in the merger's output register is not dropped. It waits with the
writer, whose current crossing stalls with it, so every crossing number that
the writer judges names exactly one crossing of its range.

A link enable and a resync restart reload the pointer as stated above and end
the wait of a link's frame ends after a drop, so the link then counts as
complete through the crossing before the reload, dropped crossings included.

An error or range token goes out once the tick of its last crossing has gone
out, so a token does not hold its link while older ticks wait. Progress does
not wait for the repeated tick of a ``WINDOW`` write, and a token waits for it
at most one beat.

``STATUS.MRG_BUSY`` is set while any enabled link's frame FIFO holds more than
``MRG_BUSY_THRESH`` words (default 48).

Translator
==========

The translator (``ak_xlt``) reads a 2,048-entry table indexed by
``{device, column}``. An entry is 64 bits, stored with SECDED:

============ ========= =======================================================
Field        Bits      Meaning
============ ========= =======================================================
X base       ``14:0``  X of row 0 of the column, 1/32 pixel
Y base       ``29:15`` Y of row 0 of the column, 1/32 pixel
Z            ``30``    side of the plane
axis         ``31``    0 when rows run along X, 1 along Y
sign         ``32``    0 when rows increase the coordinate, 1 when they decrease it
zone         ``35:33`` zone of rows below the boundary
boundary     ``44:36`` first row of the next zone, 256 with margin 0 for none
margin       ``48:45`` half width of the overlap band, rows
reserved     ``63:49`` zero
============ ========= =======================================================

For a cluster whose first row is ``r``, with boundary ``B``, margin ``M`` and
zone ``z``:

======================== ============== ==========
Rows                     Zone           Overlap
======================== ============== ==========
``r < B - M``            ``z``          0
``B - M <= r < B + M``   ``z``          1
``r >= B + M``           ``z + 1``      0
======================== ============== ==========

The zone code is ``{overlap, zone}`` with zone modulo 8. An overlap hit belongs
to its zone and to the next one.

An entry with a corrected error is used corrected, and one with an
uncorrectable error is used as read. Either result travels with the cluster as
its corrected or uncorrectable flag.

Table swap
----------

There are two copies of the table, active and shadow, and copy 0 is active
after reset. APB writes go to the shadow copy. Writing ``XLT_SWAP_CN`` with the first crossing ``S`` and then
``CTRL.SWAP`` starts a swap. From then on each cluster selects its copy by its
own crossing: the current active copy below ``S`` (by age), the new copy from
``S`` on. The swap is done when crossing ``S - 1`` closes at the writer with
the writer lag below its limit (see `Writer lag`_), or, when that close came
with the lag at its limit, once the counter has passed ``S + 2047`` and the lag
is below the limit. The writer has then closed ``S - 1``. The old copy then becomes the shadow and
``STATUS.SWAP_PENDING`` clears. ``S`` must
be a crossing that has not yet been ticked, and a second swap request while one
is pending is refused with PSLVERR. An ``XLT_SWAP_CN`` write while a swap is
pending applies to the next swap, and the pending swap keeps its crossing.

Once the swap is done, every cluster uses the new active copy, whatever its
crossing. A cluster of a crossing below ``S`` that leaves the merger after that
belongs to a closed crossing, because the writer closes crossings in order, so
the writer drops it as late. Its copy shows only in its ECC result, which is
counted and logged with the new active copy in ``{copy, index}``.

A write of ``TBL_WDATA_HI`` with table 0 selected is refused with PSLVERR and
no wait state when its setup phase falls in a cycle in which
``STATUS.SWAP_PENDING`` reads 1, which is from the first transfer after the
write of ``CTRL.SWAP`` until the swap is done. It changes neither copy,
and ``TBL_ADDR`` does not advance. Reads of both copies go ahead as usual. No
table access waits for a crossing, so a swap whose ``S`` is far ahead, a
stopped strobe or a resync cannot hold the bus. Wait for ``SWAP_PENDING`` to
clear, or for the ``SWAP_DONE`` interrupt, before you write the shadow copy
again. A resync does not cancel a pending swap. The swap is done when crossing
``S - 1`` closes, during the resync or after the restart.

Table access
------------

The translator looks up one cluster per cycle, and APB accesses to its table
(see `Tables`_) share the lookup pipeline as follows.

A write to the shadow copy is granted in the cycle in which it is requested
and made in the next cycle, beside the lookup of the active copy, before its
acknowledge. It takes no lookup cycle, so shadow writes never slow the merger,
whatever their rate.

A read of either copy passes through the decoder of the lookups and needs one
cycle in which no cluster is looked up. When the read is requested in a cycle
with a lookup and a cluster is accepted in that cycle, ``ak_mrg_ready`` is low
for the next cycle and the read is made in the cycle after. Such a cycle is
taken from the merger at most once in 16 cycles. Within 16 cycles of the last
one, a read waits for a cycle without a lookup, and takes one from the merger
when the 16 cycles have passed. A read thus starts at most 18 cycles after its
request and costs the merger at most one cycle. Table reads of any rate,
including a continuous readback of both copies, leave the merger at least 15 of
every 16 cycles, or 0.94 cluster per cycle against the 0.84 of the target load.

The lookups, table reads and scrub reads share one decoder, and table writes
and scrub write-backs share one encoder. The scrubber of a copy is therefore
granted only in a cycle with no lookup, no table read and no table access to
its copy, and a write-back also waits for a cycle with no table write. When
both scrubbers can be granted, they take turns.

Centroid
========

The centroid unit (``ak_com``) finds the cluster's center along the row axis.
With pulse heights ``p[i]`` and hit mask ``m[i]`` for ``i = 0..3``, the weights
are ``w[i] = p[i]``, or ``w[i] = m[i]`` when every ``p[i]`` is zero. Then

* ``S = w[0] + w[1] + w[2] + w[3]``
* ``T = w[1] + 2 w[2] + 3 w[3]``
* ``c = floor((64 T + S) / (2 S))``

``c`` is the center of mass in 1/32 pixel from the center of the first row,
rounded to the nearest 1/32 with halves rounded up. It ranges from 0 to 96 and
is never more than 1/64 pixel from the exact center of mass. A cluster with no
hit in its mask does not occur. The row position is ``rowpos = 32 r + c`` for
first row ``r``.

The coordinates are computed in 15 bits, modulo ``2^15``:

================ ====================== ======================
axis             X                      Y
================ ====================== ======================
0 (rows along X) ``X base +/- rowpos``  ``Y base``
1 (rows along Y) ``X base``             ``Y base +/- rowpos``
================ ====================== ======================

with minus when the entry's sign bit is set. The divider is pipelined and
accepts one cluster per cycle.

The hit record (``AK_HIT_*``, 70 bits) sent to the writer holds the crossing,
X, Y, Z, zone code, the four pulse heights, the cut, corrected and
uncorrectable flags, and the link.

Transport delay
---------------

When no unit stalls and the link's FIFO holds no earlier frame, the frame end
of a marker reaches the writer at most 64 cycles (``AK_TRANSPORT_MAX``) after
the marker's last bit arrives at the link port, and a tick reaches the writer
at most 16 cycles after its strobe. Choose ``W`` so that ``W`` strobe periods
cover the longest time from strobe ``n + 1`` to the arrival of the marker of
crossing ``n`` at the port, plus 64 cycles.

Window and close
================

The writer (``ak_wr``) keeps its own current crossing, advanced by ticks.
Crossing ``n`` opens at tick ``n``. It closes

* early, as soon as the progress field reaches ``n`` (every enabled link is
  complete through ``n``) and every write of ``n`` has been granted, or
* at the latest, at tick ``n + W + 1``. The crossing is then flagged incomplete
  if the tick's incomplete mask is not zero, and the mask goes to the error
  log.

A write of ``WINDOW`` applies from the next tick to every open crossing.
Raising it keeps open crossings open longer. Lowering it closes, at that tick,
every open crossing that the new window has passed. Such a crossing, and one
closed at its latest tick within one strobe period of the write, is flagged
incomplete unless every enabled link was complete through it, so it can carry
the flag with all its records.

Because the frame of crossing ``n`` ends after strobe ``n + 1``, a crossing
never closes before tick ``n + 1``, so on-time hits are accepted at ``W = 1``.

A hit for an open crossing is stored. A hit for a crossing that has closed is
late: it is dropped, counted (``LATE_HITS``), and sets the late flag in the
crossing's descriptor if the descriptor still names it. ``LATE_HITS`` also
counts the clusters that the merger drops at the age limit (see `Long
stalls`_). A hit for a crossing
that has not been ticked does not occur, because a cluster never passes the
tick of its own crossing.

The writer takes late hits at one per cycle. It holds up to eight crossings
whose late flags wait for the descriptor table, and later late hits of those
crossings cost no further table access. A late hit of a ninth crossing stalls
the stream until one of the eight has been passed to the table, which takes at
most 14 cycles in which no descriptor is written by a close.

An error or range token sets its cause flags on every open crossing that it
names. A crossing that it names and that has already closed was closed with
the link's incomplete flag, and the token is only counted and logged. The
writer judges a token in stream order, as it judges a hit. The token flags
exactly the crossings in which a hit of its beat would be stored, and a
crossing counts as closed for it from the tick ``n + W + 1`` on, although the
close itself can follow a few cycles later. A token and a tick in one beat are
judged in the order token, then tick.

The writer accepts one hit or token per cycle and keeps the open crossings in a
32-entry pointer cache indexed by the low five bits of the crossing. A cluster
whose crossing's corrected or uncorrectable flag is set sets that flag on the
crossing.

Event store
===========

Records and pages
-----------------

The store has four banks of 4,096 words of 72 bits (a 64-bit record and eight
check bits). A page is four consecutive words of one bank, and page number
``p`` is ``{bank[1:0], index[9:0]}``, its words at bank addresses
``{index, slot}``. A crossing's records form a chain of pages. Its first record
is in the head page. A record takes the next slot of the crossing's tail page,
and when the tail page is full (or the crossing has none) the writer takes a
new page. The records of a page all carry the same link, the previous page
toward the head, so the tail page holds ``((count - 1) mod 4) + 1`` records
and every other page four. A stored record is:

========== ========= ================================================
Field      Bits      Meaning
========== ========= ================================================
link       ``11:0``  previous page of the chain
X          ``26:12`` X
Y          ``41:27`` Y
Z          ``42``    Z
zone       ``46:43`` zone code
pulses     ``62:47`` four pulse heights, row ``i`` of the cluster in ``[50 + 4i : 47 + 4i]``
cut        ``63``    cluster cut by an error
========== ========= ================================================

Descriptors
-----------

At close, the crossing's descriptor is written to the descriptor table (1,024
entries of 64 bits plus SECDED, indexed by crossing id) and passed to the zone
reader:

=========== ========= ====================================================
Field       Bits      Meaning
=========== ========= ====================================================
head        ``11:0``  head page
tail        ``23:12`` tail page
before tail ``35:24`` page before the tail, or the tail if there is one page
count       ``49:36`` records stored
flags       ``59:50`` crossing flags 0 to 9
expired     ``60``    passed by the expiry engine with records, clear for a crossing with none
crossing    ``62:61`` crossing bits ``[11:10]``
valid       ``63``    written since the last reset or resync
=========== ========= ====================================================

The table has one port, and its accesses form a pipeline. Every access is
granted in a port cycle. A read returns its corrected word 3 cycles after its
grant (``AK_DT_READ_LATENCY``), whatever is granted behind it. A read that
modifies the entry (an expired mark, a late flag or a corrected scrub word)
writes it back in the port cycle 3 cycles after its grant, and the reads
granted in between go on. The port grants, in each cycle, the first of:

1. a write-back whose read has returned,
2. a close, which writes its entry without a read,
3. a scrub read that has waited 16 cycles (``AK_DT_SCRUB_WAIT``) since its
   interval passed,
4. a new read of the trigger unit, of APB, of a late flag or of an expiry
   mark, which take turns in that order after the last one granted,
5. a scrub read, when its interval has passed.

A close is written in the cycle in which the writer makes it and never waits
at the port. The writer holds a close back instead: it makes none for the
port cycle of a write-back, and while a read waits (a scrub read whose
interval has passed included) it makes none in the cycle after a close or a
write-back. Closes that come in a burst are therefore spread out while reads
wait.

The writer counts the cycles in a row in which these rules let it make no
close, whether or not it has a close to make. Once the count reaches 6
(``AK_DT_CLOSE_FORCE``), a waiting read no longer holds a close back, and only
the port cycle of a write-back does, until the writer may make a close again
and the count starts from 0. Because modifying reads cannot fill every port
cycle with their write-backs, the writer holds a close back for at most 7
cycles in a row (``AK_DT_CLOSE_HOLD_MAX``) whatever the read traffic. A close
that waits for nothing else is therefore made at most 7 cycles later than it
would be without reads.

The table behaves as if each access were done alone at its grant, in grant
order, and accesses in flight on one entry forward to each other to keep that
order:

* A read returns the newest value of its entry, including a write-back that
  has not reached the port yet. A read that takes its value from a write-back
  in flight reports no ECC error, because that write-back replaces the stored
  word.
* A late flag or an expiry mark modifies the newest value, and only when it
  names the crossing (valid set and crossing bits ``[11:10]`` equal) and is
  not uncorrectable.
* A write-back is dropped when a close writes its entry after its read was
  granted, because the close is the later access. A close of crossing ``n``
  that follows the expiry mark of ``n - 1024`` therefore keeps its descriptor
  unmarked.
* A scrub write-back is dropped when its entry was written by anything else
  after the scrub read was granted.

Back-to-back late flags of one crossing, a late flag beside its expiry mark,
and a write beside a scrub of one entry are therefore all kept. The expiry
mark of a crossing never races an event read of that crossing, because the
trigger unit makes no event read for an accept that is not live (see
`Accepts`_), and the mark is requested only after the expiry engine has passed
the crossing.

Reset and every resync sweep the table, writing an all-zero, invalid word to
each entry in 1,024 port cycles. The rebuild of a resync drops every
write-back whose read was granted before it, together with the late flags and
expiry marks that wait for their turn. The table grants no read during a
sweep. After reset the writer makes no close until the sweep has ended. During
the sweep of a resync it closes every crossing ticked then at once with the
resync flag and no records, without a descriptor write and without an
error-log entry. A read that waits for a sweep is not bound by
``AK_DT_WAIT_MAX``.

Each read that modifies costs two port cycles and every other access one. Per
crossing the table then needs:

====================== ================== ================== ================
Access                 Port cycles        Period 12          Period 8
====================== ================== ================== ================
close                  1 per crossing     1                  1
expiry mark            2 per crossing     2                  2
late flags             2 per crossing     up to 4            up to 2
                       with late hits
event reads            1 per accept       0.03 at 1 in 40    0.03
APB reads              1 per read         as issued          as issued
scrub reads            1 per interval     0.75 at 16         0.5 at 16
====================== ================== ================== ================

The table takes a late flag or an expiry mark into a holding register, one of
each, and a request of the trigger unit or of APB when it is raised. While a
request waits, the turns grant every other of the four requesters at most
once. The port cycles before its grant are then the reads of those turns, one
scrub read that has waited 16 cycles, the write-backs of those reads and of up
to three reads already granted, and the closes that the writer may make
between them, including the one that the close count lets through. An
exhaustive search of the rules above, started from every state that the port
can reach after a sweep, bounds them at 12 cycles, so a request of the trigger
unit, of APB, of a late flag or of an expiry mark is granted at most 12 cycles
after the table has taken it (``AK_DT_WAIT_MAX``), and its word returns 3
cycles later. A scrub read that has waited 16 cycles meets at most three port
cycles of write-backs and closes before its grant, so it is granted at most 19
cycles after its interval has passed (``AK_DT_SCRUB_GRANT_MAX``). The scrubber
therefore visits every entry within ``1024 * (SCRUB.INTERVAL + 19)`` cycles,
sweeps left out. The same search bounds the close hold at 7 cycles.

Free lists
----------

Free pages are kept in four linked lists that run through the link field of
word 0 of each page. Freeing a chain splices it onto the tail of one list with
one write: the list's tail page gets the chain's tail as its link, and the
chain's head becomes the list's tail. Because a chain's links point from tail
to head, the chain then reads in list order. The lists take splices in turn,
and a retired list is passed over.

The writer keeps a buffer of up to eight free pages, two from each list, filled
by popping the list heads in turn, one read of word 0 per pop. The buffer
counts as the head of the free list. A list never gives up its last page, so a
pop never meets a splice on one page.

A splice makes the list's old tail page poppable as soon as it is issued,
while its write to that page may still wait for its grant. The free-list
manager keeps at most one access per bank in flight, so a pop of that page
waits until the splice write has been granted and then reads the new link.
Accesses of one requester complete in order (see `Bank arbitration`_).

The writer takes pages from the buffer in turn over the lists, so the lists run
down evenly. Its next page is chosen one cycle ahead, from the state that the
buffer, the record queues and the readers had at the end of the previous
cycle, and is held in a pick register. Of each list only the buffered page
popped first is a candidate. The pick is the candidate of the first list,
counting from the list after the last take and on from list 0 after list 3,
whose bank's record queue had at least two free entries and whose bank neither
the zone reader nor the trigger unit was reading. When no candidate
qualifies, the reader condition is dropped. When still none qualifies, the
pick register stays empty and a record that needs a new page waits. A
candidate whose bank's record queue has fewer than two free entries is
therefore passed over, together with the list's second page, and so is the
list whose turn it is when its candidate's bank is being read and another
candidate is not.

A take in a cycle is already applied to the pick made in that cycle. The taken
page is no longer a candidate, the other buffered page of its list (if any) becomes that
list's candidate, and the count starts from the list after the one just taken.
A page is therefore never picked again in the cycle after its take, and
records can take new pages in consecutive cycles. The two free entries cover
the record written in the cycle of the pick and the page's first record in the
next. A page that a pop returns to the buffer becomes a candidate one cycle
later.

The turns of pops, takes and splices start at list 0 after the initialization
sweep and after every resync.

The initialization sweep and every resync build list ``j`` from the pages whose
index has ``index[1:0] = j``, in the order of increasing index and, within an
index, of the banks ``j``, ``j + 1``, ``j + 2`` and ``j + 3`` modulo 4. The
heads of the four lists then lie in four different banks, and consecutive
pages of a list are in different banks.

When the buffer is empty the writer stalls while pops are in flight. Only when
every list is down to its last page and the buffer is empty is a hit dropped,
counted (``FULL_DROPS``) and its crossing flagged store full. Pages in use
(``STORE_USED``) counts every page that is in no free list and not in the
buffer. A retired list counts as down to its last page, and retired and
quarantined pages count as in use.

Bank arbitration
----------------

Each bank grants one access per cycle, in this priority: the zone reader, the
writer's record queue, the free-list manager (splice writes, pop reads and the
sweep), the trigger unit, the scrubber. A request holds until it is granted.
Accesses of one requester complete in order, and a read returns the data of
every write granted before it. A read returns corrected data at most 4 cycles
after its grant.

A request of the first four requesters that has been refused for
``STARVE_LIMIT`` cycles in a row (default 16) is starved, and a starved request
is granted ahead of every request that is not. Starved requests of one bank
are granted one per cycle, in the order in which their refusals began, and
requests whose refusals began in the same cycle in the priority order above.
Because a bank grants one of the four in every cycle in which any of them
requests, at most three requests of a bank are starved at once. When ``k`` of
them (``k`` at most 3) are starved in the same cycle, the ``i``-th in that
order is refused ``STARVE_LIMIT + i - 1`` cycles in a row at most:

=============== ==================== =========================
Place ``i``     Refusals in a row    Granted in cycle
=============== ==================== =========================
1               ``STARVE_LIMIT``     ``STARVE_LIMIT + 1``
2               ``STARVE_LIMIT + 1`` ``STARVE_LIMIT + 2``
3               ``STARVE_LIMIT + 2`` ``STARVE_LIMIT + 3``
=============== ==================== =========================

The first cycle of the request is cycle 1. Every request of the four is
therefore granted within ``STARVE_LIMIT + 3`` cycles (19 at the default), and
a request that finds no older starved request in its bank within
``STARVE_LIMIT + 1`` cycles. A request that becomes starved later never goes
ahead of one that is already starved. The scrubber takes only cycles in which
none of the four requests the bank, and it is never starved.

``STARVE_LIMIT`` may be written at any time. A request that is waiting when it
is written is bounded by the larger of the old and the new limit, and after
several writes by the largest value that the register held during its wait.
Every figure of `Expiry`_ and `Readout latency`_ with a ``STARVE_LIMIT`` term
holds with the largest value held during the interval that it bounds.

While the writer's buffer held fewer than four free pages in the previous
cycle, a pop read goes ahead of the record writes of its bank. The writer then
raises no new record-queue request in a bank in which a pop waits. A record
write that the bank has already refused keeps its request until it is granted.
The pop is granted in the first cycle in which neither the zone reader, nor
such a record write, nor a starved request of the trigger unit takes the bank,
and like every request within the bound above.

The writer keeps a short queue of records per bank, so a bank that a reader
holds delays only that bank's writes. A crossing is closed only after every
one of its writes has been granted.

ECC
---

Every read of a SECDED memory is decoded and corrected. A corrected error
raises the corrected flag and an uncorrectable one the uncorrectable flag, on
the crossing whose data it is, and both are counted and logged with the
memory, the address and the crossing.

No ownership move follows an uncorrectable link or descriptor:

* a pop that reads an uncorrectable link retires the rest of that list, which
  then takes no splices and gives no pages;
* the expiry engine quarantines a chain whose descriptor, or whose link as
  reported by a reader, is uncorrectable, instead of splicing it.

Retired and quarantined pages are counted (``RETIRED``), logged and raise the
``RETIRED`` interrupt. The next resync reclaims them.

A count read from an uncorrectable word is never added to a counter. When the
descriptor of a quarantined chain is uncorrectable, its head, tail and count
are unknown, so the quarantine adds nothing to ``RETIRED``. It is still logged
as a retired chain (cause 16, source 18), with the crossing id as detail in
place of the head page, and it raises the ``RETIRED`` interrupt and sets
``STATUS.RETIRED``. The pages of that chain stay out of every free list, so
``STORE_USED`` keeps counting them until the next resync. ``RETIRED``
therefore counts exactly the pages of retired lists and of chains quarantined
with a correctable descriptor, each chain as ``ceil(count / 4)`` pages of its
descriptor's count.

Scrubber
--------

The scrubber reads every word of every SECDED memory in turn (store banks,
descriptor table, both translator tables, mask banks), one word of each memory
every ``SCRUB.INTERVAL`` cycles (default 16, at least 8) and only in a cycle in
which no other requester is granted that memory. The next read of a memory
is issued ``SCRUB.INTERVAL`` cycles after the previous one, or later when the
memory is busy then. A corrected word is written back
corrected, unless the word was written after the scrub read, in which case the
write-back is dropped. Scrub results are counted and logged like every other
ECC result but flag no crossing.

Zone outputs
============

The zone reader (``ak_zrd``) takes closed crossings in close order. It walks
each chain from its tail page to its head page and sends every record to the
zone FIFO of its zone, and also to the next zone's FIFO when its overlap bit is
set. It then puts an end marker into all eight FIFOs, including for a crossing
with no records. Zone stream beats are:

============== =========== =========================================
Beat           Bits        Field
============== =========== =========================================
record         ``63:62``   ``01``
               ``61:52``   crossing id
               ``51:37``   X
               ``36:22``   Y
               ``21``      Z
               ``20:17``   zone code
               ``16``      cut
               ``15``      corrected error in this record
               ``14``      uncorrectable error in this record
               ``13:0``    zero
end marker     ``63:62``   ``10``
               ``61:52``   crossing id
               ``51:38``   records sent to this zone for the crossing
               ``37:22``   crossing flags
               ``21:0``    zero
============== =========== =========================================

TLAST is set on the end marker and clear on records. Records of a crossing
leave in chain order, from the newest page to the oldest and within a page in
slot order. The order of records within a crossing carries no meaning, and a
checker should compare them as a set.

The end marker's flags are the descriptor's flags with the ECC results of the
walk ORed in. A late hit of crossing ``n`` taken between tick ``n + W + 1``
and the close sets the late flag of its end marker. An uncorrectable link ends the walk: the records read so far are
sent, and the end marker carries the uncorrectable flag.

The zone reader keeps reads in flight across page and crossing boundaries and
sustains one record per cycle while the zone FIFOs have room. Each zone FIFO
holds 16 beats and takes an end marker and the next crossing's record in the
same cycle. A full zone FIFO stalls the walk.

Latency
-------

The end marker of crossing ``n`` appears on every zone output within
``(W + 1) P + 64`` cycles of strobe ``n``, where ``P`` is the strobe period,
while every zone output is ready, ``STARVE_LIMIT`` is 2 or more and the store
runs at the rates of `Budgets`_. For a crossing that closes at its latest tick
add one cycle for each of its records, because the end marker follows the
whole walk. At a ``STARVE_LIMIT`` of 1 a store request refused once goes ahead
of the zone reader, and after a burst of events the zone reader's backlog need
not drain, so the bound does not hold.

Trigger and readout
===================

Accepts
-------

An accept names a crossing id. The trigger unit (``ak_l1``) extends it to the
latest crossing, not after the current one, whose id matches, so its age is 0
to 1,023. The accept is live if that age is at most ``L`` and the expiry
engine has not passed the crossing. Liveness is decided in the expiry engine's
stage, with a bypass for an accept in that stage, so an accept and an expiry
never both miss each other.

Accepts enter a 32-entry queue in arrival order, and every accept yields
exactly one event, in accept order. Two accepts for one crossing yield two full
events. An accept holds its entry from its arrival until the trailer of its
event has been sent, and ``L1_BUSY_THRESH`` is compared with the number of
entries held.

* A live accept for a crossing that is still open waits at the head of the
  queue until the crossing closes.
* An accept that is not live, or whose descriptor no longer names its crossing
  or is marked expired, gets an empty event flagged expired.
* An accept whose descriptor read is uncorrectable gets an empty event flagged
  uncorrectable ECC and not expired, because the entry's contents are unknown.
  This also applies when the uncorrectable read was the expiry engine's, made
  while the accept was queued.
* An accept that finds all 32 entries held, live or not, takes no entry. It is
  answered in its turn by an empty event flagged trigger overflow, with the
  crossing id field ``0x3FF`` because the accept is not stored.
* An accept that arrives while the writer lag is at its limit (see `Writer
  lag`_) is treated in the same way, live or not, even with entries free.
  Between two accepts that take an entry, at most 1,023 accepts that take
  none are answered, and any further ones get no event. Each accept that gets
  no event is counted in ``ACCEPTS_LOST`` and logged with cause 10 (trigger
  overflow), source 21, the current crossing number and the accept's crossing
  id as detail, so ``ACCEPTS`` equals ``EVENTS`` plus ``ACCEPTS_LOST`` once
  the queue has drained. Its event number is still counted.
* During the initialization sweep and a resync, accepts get empty events
  flagged resync. These events hold entries like the others, so such an accept
  that finds all 32 entries held gets a trigger overflow event instead.

An accept is sampled at a rising edge ``e`` of ``ak_clk``. It finds the 32
entries held if 32 entries are still held after edge ``e + 1``. An entry whose
trailer is transferred at edge ``e + 1`` or earlier is therefore free for it,
and one whose trailer moves at edge ``e + 2`` or later is not. Every accept
sampled before edge ``e`` has already taken its entry or been counted as
overflowed by then. The writer lag is compared with its limit as it stands
after edge ``e + 1`` as well.

Events
------

An event is a header, the crossing's records and a trailer, as 64-bit beats on
the readout stream:

=========== ========== ==================================================
Beat        Bits       Field
=========== ========== ==================================================
header      ``63:60``  ``0xE``
            ``59:50``  crossing id
            ``49:36``  record count from the descriptor
            ``35:20``  crossing flags as known from the descriptor
            ``19:12``  event number, the accept's number modulo 256
            ``11:0``   zero
record      ``63:12``  the stored record
            ``11:2``   zero
            ``1``      uncorrectable error in this record
            ``0``      corrected error in this record
trailer     ``63:62``  ``11``
            ``61:48``  records actually sent
            ``47:32``  final flags
            ``31:0``   CRC-32 of the header and the records
=========== ========== ==================================================

TLAST is set on the trailer. The event number counts every accept from zero
after reset or resync, overflowed ones included. Records leave in the chain
order of the zone outputs. The final flags are the header's flags with every
ECC result of the walk, a cut walk (uncorrectable) and the event flags
(trigger overflow, expired, resync) ORed in, and they are the authoritative
flags of the event. An empty event has a header with count 0 and a trailer
with count 0, and both carry the event flag that caused it. Every empty event
other than an overflow event carries the accept's crossing id. Bits ``[63:12]``
of a record beat are the stored record's bits ``[63:12]``.

The CRC is CRC-32/BZIP2 (polynomial ``0x04C11DB7``, initial value
``0xFFFFFFFF``, no reflection, final XOR ``0xFFFFFFFF``) over the header and
record beats, most significant bit first.

``STATUS.L1_BUSY`` is set while the queue holds more than ``L1_BUSY_THRESH``
entries (default 24), and while the writer lag is at its busy level.

Readout latency
---------------

While ``ak_ro_tready`` is high, the trailer of an event is transferred within

``96 + (STARVE_LIMIT + 1) * N``

cycles of its start, where ``N`` is the number of records that the event
carries (0 for an empty event). Cycles with ``ak_ro_tready`` low are not
counted. The start is the latest of:

* the edge at which the accept is sampled,
* the transfer of the trailer of the event before it, and
* for a live accept whose crossing was still open, the close of that
  crossing.

The close of a crossing comes before its end marker on every zone output, so
a testbench can start from the first of those end markers instead. A live
accept for an open crossing therefore waits for the close and then for at most
the figure above. At the default ``STARVE_LIMIT`` of 16, an event of 32
records ends within 640 ready cycles of its start.

The figure is made of 3 cycles to the head of the queue, a descriptor read of
up to 32 cycles (one read of the expiry engine ahead of its own, each granted
within ``AK_DT_WAIT_MAX`` and returned 3 cycles later), at most
``STARVE_LIMIT + 2`` cycles for the free port when the event frees a chain,
and the beat pipeline. It holds after the initialization sweep, outside a
resync and while no ECC error is reported.

The figure counts each store read of the trigger unit, and the writer's access
behind the free port, as granted within ``STARVE_LIMIT + 1`` cycles. A request
that is starved in place 2 or 3 of its bank (see `Bank arbitration`_) waits up
to two cycles more, so while several requests are starved in one bank at once
the trailer is transferred within

``98 + (STARVE_LIMIT + 3) * N``

ready cycles of its start (706 at the default for 32 records).

Writer lag
----------

The writer lag is the current crossing minus the crossing of the newest tick
that the writer has taken. It grows by one at a strobe and shrinks by one at
every tick that the writer takes, and it is counted in 48 bits. A resync
starts the count again from the two crossing numbers. While the stream flows
the lag stays at 0 or 1. It grows while the writer holds the stream, for
example when a stalled zone output keeps it from passing descriptors to the
zone reader, and nothing in the block limits how far it can grow. The trigger unit acts at two levels of it:

============ ========= =================================================
Level        Lag       Effect
============ ========= =================================================
busy         992       ``STATUS.L1_BUSY`` and so ``ak_busy_o`` are set
limit        1,984     accepts take no entry (see `Accepts`_)
============ ========= =================================================

``STATUS.L1_BUSY`` follows the busy level 2 cycles later, and accepts are
compared with the limit as stated in `Accepts`_. Below the limit every accept
is judged as described there, so a live accept is never answered as expired
because the writer is behind. It waits at the head of the queue until its
crossing closes.

The limit keeps the expiry engine fewer than 3,072 crossings
(``4096 - 1024``) behind the counter when an accept is judged, because the
engine is behind by at most the lag plus ``W + 2`` plus the 1,024 entries of
the descriptor table.
Entries already queued when the lag reaches the limit are still answered
correctly however far the writer falls behind afterwards. The expiry engine
counts its own age past 4,096 crossings in 49 bits, so however far it falls
behind, it passes every crossing older than ``L`` as soon as the zone reader
has finished it, and none is freed early.

When the zone outputs are ready again, the writer closes the crossings that it
lags behind in order. The merger counts the ticks that wait for the writer in
48 bits as well, so every strobe gets its own tick, in order, up to a lag of
``2**48 - 1`` crossings. That is more than 57 days of stalled zone outputs at
a strobe period of 8 cycles and 450 MHz, and a longer stall is outside the
block's range. The writer closes crossing ``n`` only after the expiry engine has
passed crossing ``n - 1024`` (see `Expiry`_), and after a stall of more than
about ``1024 - L`` crossings the engine, which passes due crossings one at a
time, sets the pace. While the lag is above 1 and every zone output is ready,
consecutive end markers on a zone output are at most ``56 + 2 * STARVE_LIMIT``
cycles apart (88 at the default), plus one cycle for each record that the later
crossing sends to that output. Of this, ``40 + 2 * STARVE_LIMIT`` is the
engine's pass and 16 is the close and the walk of the zone reader. While the
strobe goes on, the lag falls only by the crossings closed beyond those ticked
meanwhile. The engine passes a crossing without records in about 7 cycles, so
at a strobe period of 8 the lag falls by about one crossing in seven strobes
once the engine sets the pace. The readout
bound (see `Readout latency`_) holds throughout, because it counts from the
close of a live accept's crossing. The end-marker bound (see `Latency`_)
applies again to a crossing once the lag is back at 0 or 1 and the engine has
passed every crossing of age ``1024 + W + 1`` or more, so that the close of
the crossing does not wait for the engine.

Expiry
------

The expiry engine takes crossings in order as their age reaches ``L + 1`` and
the zone reader has finished them. If no live accept for the crossing is queued
or being read, it splices the chain onto a free list and marks the descriptor
expired. Otherwise it copies the descriptor into every live queue entry that names
the crossing and holds no copy yet and marks the descriptor expired at once,
and the newest of those entries frees the chain once the last record of its
own event has been read from the store. Behind a stalled readout that is before
the trailer is sent, and no data is lost, because every record of the chain has
then been read. Entries with a copy never read the descriptor table again and never
wait for an open crossing, so a readout stalled for a whole wrap of the
crossing number still sends the right records. Events leave in queue order,
so the newest matching entry is the last to read the chain. The copy and an entry's retirement happen in one stage, so a chain is
never without an owner.

A crossing is due at the first edge at which its age is at least ``L + 1``,
the zone reader has finished it (its end marker is in every zone FIFO), the
expiry engine has passed the crossing before it, the initialization sweep has
ended and no resync is in progress. The engine passes a due crossing within
``40 + 2 * STARVE_LIMIT`` cycles (72 at the default). A chain that no queued
accept takes is then returned to a free list. The writer takes its free
command within ``STARVE_LIMIT + 2`` cycles and grants its splice write within
``STARVE_LIMIT + 1`` cycles after that, so the chain is in a free list within
``44 + 4 * STARVE_LIMIT`` cycles (108 at the default) of the due edge. A
handed-over chain is in a free list within ``2 * STARVE_LIMIT + 3`` cycles of
the transfer of the trailer of its newest entry's event. These figures
hold while no ECC error is reported and no chain is quarantined, because a
quarantine waits for the writer's log port.

Every ``STARVE_LIMIT`` term of these figures is a wait for one store grant,
directly or behind the writer's free port, counted at ``STARVE_LIMIT + 1``
cycles. A request starved in place 2 or 3 of its bank waits up to two cycles
more, so while several requests are starved in one bank at once the figures
become:

=================================== ============================ ===========
Step                                Bound in cycles              Default
=================================== ============================ ===========
due edge to the pass                ``44 + 2 * STARVE_LIMIT``    76
free command taken by the writer    ``STARVE_LIMIT + 4``         20
splice write granted after that     ``STARVE_LIMIT + 3``         19
due edge to the chain in a list     ``52 + 4 * STARVE_LIMIT``    116
trailer to a handed-over chain      ``2 * STARVE_LIMIT + 7``     39
=================================== ============================ ===========

Ownership also follows these rules:

* The writer closes crossing ``n``, which writes descriptor entry
  ``n mod 1024``, only after the expiry engine has passed crossing ``n - 1024``.
* A descriptor with records that the expiry engine has passed, whether its
  chain was spliced, handed over or quarantined, is marked expired and answers
  every later read as expired, unless the entry itself is uncorrectable (see
  `Accepts`_).
* An uncorrectable link found by the trigger unit's walk goes to the entry
  that frees the chain, which then quarantines it, or else to the expiry
  engine if it has not passed the crossing yet.
* A pop whose link read is uncorrectable still moves the head page into the
  buffer, because its number came from the head register. A free that finds
  every list retired quarantines the chain.
* After a resync restart an accept for a crossing from before the restart is
  not live and gets an empty event flagged expired.

A page is therefore always in exactly one place: a free list or the buffer, an
open or closed chain, a readout that owns its free, or retired.

Trigger busy
------------

``ak_busy_o`` is high while ``STATUS.L1_BUSY``, ``STATUS.MRG_BUSY`` or
``STATUS.RESYNC_BUSY`` is set, during reset and during the sweep.

``STATUS.L1_BUSY`` follows the count of entries held at the next edge. An
accept sampled at edge ``e`` that takes an entry counts from edge ``e + 2``, so
the bit can rise at edge ``e + 3``, and an entry stops counting at the edge
that transfers its trailer, so the bit can fall at the edge after.
``STATUS.MRG_BUSY`` follows the fill of the link FIFOs at the next edge. A
write of ``L1_BUSY_THRESH`` or ``MRG_BUSY_THRESH`` takes effect at the edge
that completes it, and the bit follows at the edge after. ``ak_busy_o``
changes at the same edge as the bits.

Crossing flags
==============

Every flag is set on the crossing it affects. The zone end marker, the
descriptor and the event header and trailer carry them in this layout.

===== ===================== ===================================================
Bit   Flag                  Set by
===== ===================== ===================================================
0     CRC error             a receiver token or range token
1     lost alignment        a receiver token or range token
2     link FIFO overflow    a receiver token or range token (overflow, too long)
3     malformed sequence    the parser
4     time stamp            the parser (window, slip)
5     incomplete link       the latest close with a link missing
6     late hit              a late hit for the crossing
7     store full            a hit dropped for want of a page
8     corrected ECC         a corrected error on the crossing's path
9     uncorrectable ECC     an uncorrectable error on the crossing's path
10    trigger overflow      event flag
11    expired               event flag
12    resync                event flag, and every crossing closed by a resync
13-15 reserved              zero
===== ===================== ===================================================

Counters, error log and interrupt
=================================

Every counter is 32 bits, saturates, and is cleared by ``CTRL.COUNTER_CLEAR``.
A clear in the same cycle as an increment wins, and the increment is lost.
Events of one counter that several sources raise in one cycle all count (for
example the masked pixels of every link, or corrected errors in two memories).

The error log is a 32-entry FIFO. An entry holds the crossing number, a cause,
a source and 16 bits of detail:

* cause 0 to 12 is the crossing flag of that bit, 16 is retired pages, 17 a
  frame too long, 18 a TMR correction, 19 a dropped hit-map update;
* source 0 to 15 is a link, 16 the merger, 17 the translator, 18 the writer,
  19 the store, 20 the zone reader, 21 the trigger unit, 22 the monitor, 23 the
  control unit;
* detail is the incomplete mask for cause 5, ``{device, column}`` for cause 19,
  zero for cause 17 and for every entry of a link (source 0 to 15), and the
  memory address otherwise:
  ``{bank, word}`` in the store, ``{copy, index}`` in the translator, the
  table index in the mask, and the crossing id in the descriptor table.

The receivers and parsers report the errors of a link as tokens (see
`Tokens`_), and the writer logs every token alike, whether its causes come
from the receiver (CRC error, lost alignment, overflow) or from the parser
(malformed sequence, time stamp). A token whose first crossing has already
closed is logged once, with the link as source, the lowest cause bit of the
token as cause, that crossing and zero detail. A token whose first crossing is open sets its flags
on the crossings it names and leaves no log entry, so the errors of a link on
open crossings are seen in the crossing flags and the per-link counters only.
Logging them too would add an entry for every frame of a link that keeps
failing, while the flags already name each crossing. The receiver itself logs
only a frame too long (cause 17), on the crossing current when the frame is
cut.

Entries that several sources send in one cycle are all kept. Each source has a
two-entry queue in front of the log, and one entry per cycle enters the log.
The writer's queue is taken whenever it holds an entry, and the other queues
are taken in turn in the cycles that it leaves free. The writer sends at most
one entry per cycle, so its queue never fills, and a writer entry that reaches
the control unit is lost only when it finds the log full. An entry of another
source that finds its queue full, and any entry that finds the log full, is
dropped and counted in ``ERRLOG_STATUS.LOST``. A push and a pop in the same
cycle both take place. Note that while the writer sends an entry in every
cycle, the other sources wait, and a source that raises a third entry in that
time loses it.

The writer is one source with entries of several causes: incomplete closes,
descriptor-table results, tokens of closed crossings and free-list results. It
keeps them in a 16-entry queue of its own, in arrival order, and passes the
oldest one to its queue of the log in every cycle. Tokens of closed crossings
and incomplete closes together come at most one per beat that the writer
accepts, because a tick beat carries no token and a tick closes at most one
crossing late, so a run of them keeps at most two entries waiting. A table
result comes at most once per descriptor read. A free-list entry waits in its
list until the queue holds at most two entries. The queue therefore holds a run
of tokens of closed crossings at one per cycle, an incomplete close at every
tick and at least 11 table results. An entry that finds the queue full is
dropped and counted in ``LOST``.

``CTRL.ERRLOG_CLEAR`` empties the log and every source queue and clears
``LOST`` at the end of the cycle in which its write completes (the cycle with
``ak_pready_o`` high). Entries raised and drops made before that cycle go with
the clear. Entries raised in that cycle enter the emptied queues, and drops in
that cycle count in ``LOST`` after the clear. The writer's own queue is not
emptied, so its waiting entries enter the log after the clear. A drop shows in
``LOST`` from the second cycle after it.

``ak_irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. Interrupt causes set
their status bit, and a write of 1 clears it. ``IRQ_STATUS.COUNTER`` is set
when a counter saturates. A set and a clear of one bit in
the same cycle leave it set.

Resync
======

Writing ``CTRL.RESYNC`` starts a resync, which runs in order:

1. Stop committing link frames. Frames still in the receivers are discarded.
   A frame whose marker has arrived 10 or more cycles before the edge that
   completes the write to ``CTRL.RESYNC`` is committed, and one whose marker
   arrives later may be discarded.
2. Drain the front end. Open clusters close cut, and every cluster and token
   leaves the FIFOs. Ticks go on.
3. Close every open crossing with the resync flag.
4. Let the zone reader finish every crossing closed up to the end of step 3.
5. Finish the event in progress, and answer queued and newly arriving accepts
   with empty events flagged resync.
6. Freeze the expiry engine and the frees owned by queue entries. Queued
   accepts that are not being read become empty resync events, and the
   free-list manager starts no new pop. A crossing whose descriptor entry is
   still held by the frozen engine is passed to the zone reader without a
   descriptor write, and the rebuild reclaims its pages.
7. Rebuild the free lists from every page, retired ones included, and
   invalidate the descriptor table. The rebuild starts once the writer has
   closed, the zone reader has finished every crossing closed up to the end
   of step 3, the event in progress has been sent, the trigger unit has
   started the event of every accept sampled before the resync began,
   overflow events included, no pop is in flight and no splice request is
   pending.
8. Wait for the next strobe with ``ak_bx_mark_i``. At that strobe the crossing
   counter restarts at 0, together with the writer's crossing, the expiry
   pointer and the zone reader's finished pointer, the parsers enter adopt
   mode, the completion pointers are reloaded, and the links resume.

From step 3 to the restart, the writer closes every newly ticked crossing at
once with the resync flag and no records, so the zone outputs keep receiving
an end marker for every crossing. Steps 4 and 7 do not wait for these
crossings, and one that finishes after the restart does not count as finished
for the expiry of the new run. Event numbers restart at 0 at the restart,
and an accept sampled with the marked strobe gets an empty resync event,
numbered 0 of the new run.

Accepts that arrive during the resync do not hold step 7, but every event
owed when the resync began must have been started first. At the restart the
trigger unit therefore owes events only for accepts sampled after that
resync began, and the accepts that are counted on its newest entry or among
its pending overflow events after the restart are numbered from 0 behind at
most one earlier run of numbers. For this rule the resync
begins at the edge that completes the write to ``CTRL.RESYNC``, and an accept
sampled at an earlier edge is sampled before it.

While the readout is ready, the trigger unit starts an empty event every 2
cycles, and every queued accept that is not being read is answered by an
empty resync event. Its part of step 7 therefore ends within ``2 E`` cycles
after the event in progress, where ``E`` is the number of events owed when
the resync began. With 32 entries queued and 1,023 overflow events owed
(``E`` = 1,055), that is 2,110 cycles, and the drain runs beside steps 1 to
6. The queue can hold more only while accepts arrive faster than one every 2
cycles for a long time, because every entry can then carry 1,023 overflowed
accepts. At the largest ``E`` of 33,791 (32 entries of 1,024 events and
1,023 pending overflow events) the trigger unit alone needs 67,582 cycles, so
steps 1 to 7 can then take longer than ``AK_RESYNC_MAX``.

A stalled readout holds step 7 until the owed events have been started, as
it already holds it for an event in progress that cannot finish. Release the
readout to let the resync go on.

``STATUS.RESYNC_BUSY`` is set from the write to the restart. Steps 1 to 7 take
at most 40,000 cycles (``AK_RESYNC_MAX``) while every output is ready and the
trigger unit owes at most 1,055 events when the resync begins, and step 8
then waits for the marked strobe. ``STATUS.RESYNC_WAIT_MARK`` is set only
once the writer has closed every crossing ticked so far. The ``RESYNC_DONE``
interrupt is set at the restart. A write to ``CTRL.RESYNC`` that completes at
the edge of the marked strobe or earlier in a resync is ignored. A write that
completes at the next edge or later starts a new resync, and
``STATUS.RESYNC_BUSY`` then stays set across the restart. A frame whose marker
arrived before that restart is discarded, so step 1 commits no frame of the old
run.

Every crossing whose strobe comes before the marked strobe gets its end
marker. A crossing whose tick is still on its way to the writer at the restart
closes with the resync flag ahead of crossing 0, so its end marker can follow
the restart.

Registers
=========

Access
------

The APB4 slave has a 16-bit byte address and 32-bit data. A register access
completes with no wait state. A table access is held with ``ak_pready_o`` low
until it is done (see `Tables`_). PSLVERR is raised, and a write has no effect,
for an unmapped address, a write to a read-only register, a write with
``ak_pstrb_i`` other than ``0xF``, a value outside a register's range, a write
that sets a bit outside the register's fields, a ``TBL_ADDR`` write that names
no table, and a write of table 0 while a translator swap is pending (see
`Table swap`_). An address with bits ``[1:0]`` not zero is unmapped.
Reads of write-only fields return zero. Configuration registers are
triplicated and majority voted every cycle.

Register map
------------

======= ===================== ==== ============= ==================================================
Address Name                  Type Reset         Fields
======= ===================== ==== ============= ==================================================
0x000   ID                    RO   0x414B5044    block identifier
0x004   VERSION               RO   0x00010000    interface version
0x008   CTRL                  W1   0             0 RESYNC, 1 SWAP, 2 ERRLOG_CLEAR, 3 COUNTER_CLEAR
0x00C   STATUS                RO   0             0 READY, 1 RESYNC_BUSY, 2 SWAP_PENDING, 3 BUSY,
                                                 4 MRG_BUSY, 5 L1_BUSY, 6 ERRLOG_NONEMPTY,
                                                 7 RETIRED, 8 RESYNC_WAIT_MARK
0x010   LINK_ENABLE           RW   0xFFFF        bit ``l`` enables link ``l``
0x014   LINK_FORMAT           RW   0x0000        bit ``l`` set for the context format
0x018   HIT_MODE              RW   0x0000        bit ``l`` set for group mode
0x01C   WINDOW                RW   8             ``[4:0]`` W, 1 to 30
0x020   LATENCY               RW   1000          ``[9:0]`` L, ``W + 2`` to 1,000
0x024   MRG_BUSY_THRESH       RW   48            ``[6:0]`` link FIFO words
0x028   L1_BUSY_THRESH        RW   24            ``[5:0]`` queue entries
0x02C   STARVE_LIMIT          RW   16            ``[7:0]`` cycles, 1 to 255
0x030   MON_PERIOD            RW   1024          ``[15:0]`` crossings per hit-map period, 2 to
                                                 65,535, 0 stops swaps
0x034   SCRUB                 RW   0x00100001    0 ENABLE, ``[31:16]`` INTERVAL, 8 to 65,535
0x038   XLT_SWAP_CN           RW   0             ``[11:0]`` first crossing of the new table
0x03C   CROSSING              RO   0             ``[11:0]`` current crossing
0x040   IRQ_STATUS            W1C  0             0 ERRLOG, 1 COUNTER, 2 RETIRED, 3 RESYNC_DONE,
                                                 4 SWAP_DONE, 5 TMR
0x044   IRQ_ENABLE            RW   0             as IRQ_STATUS
0x048   ERRLOG0               RO   0             31 VALID, ``[30:26]`` cause, ``[25:21]`` source,
                                                 ``[11:0]`` crossing
0x04C   ERRLOG1               RO   0             ``[15:0]`` detail; the read pops the entry
0x050   ERRLOG_STATUS         RO   0             ``[5:0]`` FILL, ``[31:16]`` LOST
0x054   STORE_USED            RO   0             ``[12:0]`` pages in use
0x058   STORE_PEAK            RW   0             ``[12:0]`` peak of STORE_USED; a write sets it to
                                                 STORE_USED
0x05C   RETIRED               RO   0             ``[12:0]`` pages retired or quarantined
0x060   TMR_ERRORS            RO   0             ``[15:0]`` TMR corrections
0x064   HMAP_STATUS           RO   0             0 idle buffer, ``[31:16]`` swaps
0x100   FLAG_COUNT[i]         RO   0             crossings closed with flag ``i`` (``i`` = 0 to 9),
                                                 events with flag ``i`` (``i`` = 10 to 12), at
                                                 ``0x100 + 4i``
0x140   LATE_HITS             RO   0             hits dropped late
0x144   FULL_DROPS            RO   0             hits dropped for want of a page
0x148   ECC_CORRECTED         RO   0             corrected errors in every memory
0x14C   ECC_UNCORRECTABLE     RO   0             uncorrectable errors in every memory
0x150   ACCEPTS               RO   0             accepts received
0x154   EVENTS                RO   0             events sent
0x158   HMAP_DROPS            RO   0             hit-map updates dropped
0x15C   SWEEP_DISCARDS        RO   0             link words discarded while not ready
0x160   MASKED_HITS           RO   0             pixel hits removed by the mask
0x164   CLUSTERS              RO   0             hits stored
0x168   CLOSED                RO   0             crossings closed
0x16C   ACCEPTS_LOST          RO   0             accepts answered by no event
0x200   LINK[l]               RO   0             per-link counters at ``0x200 + 0x20 l``
0x800   TBL_ADDR              RW   0             ``[31:28]`` table, ``[23:0]`` index
0x804   TBL_WDATA_LO          RW   0             write data ``[31:0]``
0x808   TBL_WDATA_HI          RW   0             write data ``[63:32]``; the write performs the
                                                 table write
0x80C   TBL_RDATA_LO          RO   0             the read performs the table read, data ``[31:0]``
0x810   TBL_RDATA_HI          RO   0             data ``[63:32]`` of the last table read
0x814   TBL_STATUS            RO   0             0 CORRECTED, 1 UNCORRECTABLE, of the last read
======= ===================== ==== ============= ==================================================

``CTRL`` bits are write-one actions, and ``CTRL`` reads as ``STATUS[2:1]`` in
bits ``[1:0]``. ``STATUS.BUSY`` reads ``ak_busy_o``. A write of ``WINDOW`` that would break ``L >= W + 2``, and a
write of ``LATENCY`` out of range, are refused with PSLVERR. A ``WINDOW`` write
takes effect as given in `Window and close`_. A ``LATENCY`` write applies at
once to every crossing that the expiry engine has not passed, and a crossing
that it has passed stays expired.

Per-link counters
-----------------

======== ==================================
Offset   Counter
======== ==================================
0x00     raw words received after the sweep
0x04     good frames
0x08     CRC errors
0x0C     losses of alignment
0x10     overflows
0x14     frames too long
0x18     malformed sequences
0x1C     time-stamp errors
======== ==================================

Words of a disabled link are counted neither here nor in ``SWEEP_DISCARDS``.

Tables
------

``TBL_ADDR`` selects a table and an index, and the index advances by one after
each write of ``TBL_WDATA_HI`` and each read of ``TBL_RDATA_HI``.

====== ======================= ============ ==========================================
Table  Contents                Access       Index
====== ======================= ============ ==========================================
0      translator, shadow copy read, write  ``{device, column}``, 0 to 2,047
1      translator, active copy read         ``{device, column}``
2      noisy-pixel mask        read, write  ``{device, column, row[7:6]}``, 0 to 8,191
3      hit map, idle buffer    read         ``{device, column, row[7:6]}``, 0 to 8,191
4      descriptor table        read         crossing id, 0 to 1,023
====== ======================= ============ ==========================================

A table index beyond its table, or a write to a read-only table, is refused
with PSLVERR. A table read returns corrected data and sets ``TBL_STATUS``.

Apart from the sweep, a table access waits as follows. A translator access
waits as given in `Table access`_ and a descriptor read as given in
`Descriptors`_. A mask access takes its bank ahead of the lookups and the
scrubber, so it never waits for them. A hit-map read waits only while updates
of the period just finished are still being written, which is at most until 15
cycles after the swap.

Hit map
=======

The monitor (``ak_mon``) keeps one bit per pixel in two buffers, active and
idle. Every cluster leaving the merger sets the bits of the pixels in its hit
mask in the active buffer. At the end of each integration period of
``MON_PERIOD`` crossings, counted in ticks, the buffers swap in one cycle, and
the new active buffer reads as zero. The idle buffer is read through table 3. Both buffers read as zero after a
reset. A new ``MON_PERIOD`` counts from the last swap, and a period that is
already that long when the value is written ends at the next strobe.
A period holds the clusters that pass the merger output between two swaps, so a
cluster of a late link can fall into the period after the one its crossing
ended in.

Each buffer is interleaved over eight RAMs by ``col[2:0] ^ dev[2:0]``, and each
RAM has its own queue of six entries. An entry holds the updates of one quarter
of a word, and a cluster belongs to the quarter of its first row (rows ``64q``
to ``64q + 63``, with ``q`` = ``row[7:6]``). An update is merged into a queued
entry of its word and quarter, and otherwise takes a new entry. At the target
load (see `Budgets`_) no update is dropped. The hit map never stalls
the data path, and an update that finds its queue full is dropped and counted
(``HMAP_DROPS``). Updates of the period just finished are written within 15
cycles of the swap, and a table 3 read waits for them. Because a period of one
crossing could swap again before they are written, ``MON_PERIOD`` refuses 1.

When requests meet
==================

================================================ ============================================
Requests                                         Outcome
================================================ ============================================
APB write and hardware update of one counter     the clear wins, the increment is lost
APB clear and hardware set of an IRQ bit         the bit stays set
error-log push and pop in one cycle              both take place
swap request and a cluster lookup                the cluster's own crossing selects the copy
APB write of table 0 while a swap is pending     refused with PSLVERR and no wait state
APB table access and the sweep                   the access waits until the sweep ends
APB mask table write and lookups of the word     a hit committed by its receiver after the
                                                 write has completed sees the new word, and
                                                 an earlier hit may see either word
accept and expiry of one crossing                decided in one stage: live at age ``L`` or
                                                 below and not yet passed, expired otherwise
two accepts for one crossing                     two full events, in accept order
scrub write-back and a write to the same word    the write-back is dropped
zone read, record write, splice, pop, event      per-bank priority as in `Bank arbitration`_
read and scrub in one bank
resync and an event in progress                  the event is finished with its own data, and
                                                 later accepts get empty events flagged resync
resync write during a resync                     ignored
link enable change during traffic                the link's parser enters adopt mode and its
                                                 pointer is reloaded
``LINK_FORMAT`` or ``HIT_MODE`` write and frames  a frame committed after the write completes is
of the link                                      decoded in the new setting, an earlier frame
                                                 in either
================================================ ============================================

Budgets
=======

At the target load (period 12, fifteen links at a mean of 9/16 cluster per
crossing and one at three times that, 10.1 clusters per crossing) the merger
and writer run at 0.84 cluster per cycle. Per crossing the four banks offer 48
accesses, of which about 10 record writes, 10 zone reads, 2.9 page pops, one
splice and, on one crossing in 40, about 10 event reads are used. A crossing
uses about 2.9 pages, so 1,001 crossings of latency hold about 2,900 of the
4,096 pages on average.

The noisy-pixel mask is read at most once per cluster, and once more for a
cluster whose rows cross a 64-row block, where a hit that the mask removes and a
group word with no nonzero pulse height count as clusters (see `Clusterizer and
noisy-pixel mask`_). At
the target load that is at most 10.4 reads per
crossing, or 0.86 per cycle over the four mask banks. With the devices of each
link spread over the banks, every bank serves about 0.22 read per cycle of the
one it can grant, and the hot link needs 0.14 per cycle. At period 8 with the
same load per cycle these figures are unchanged. A clusterizer keeps up to
eight pixel items and their reads in flight, so it takes one pixel item per
cycle while the mask takes each read within three cycles of its request. The scrubber takes its
mask reads from the cycles left over.
