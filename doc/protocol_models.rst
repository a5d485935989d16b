Protocol models
===============

The page and crossing lifecycle of the event store is a memory-ownership
protocol shared by the store writer (ak_wr), the event store (ak_sto), the
zone reader (ak_zrd) and the trigger unit (ak_l1). It is checked with two
Murphi models before that RTL is written:

* ``dv/protocol/ak_pages.m`` models the units as message exchanges and checks
  page ownership, event contents, event order and progress.
* ``dv/protocol/ak_wrpipe.m`` models the writer pipeline cycle by cycle and
  checks that no record is lost or misplaced and that the pointer cache stays
  consistent.

The rules that the models needed are listed at the end of this document. The
specification (Ackee-PDC Interface Specification) states each of them, and the
RTL testbench runs the directed test given with each.

Running the models
------------------

You need Rumur (Debian package ``rumur``) and a C compiler. Run::

   make BUILD=build-model model

The model list is in ``dv/protocol/models.mk``. An entry can override
constants of the model (``ak_pages.m:ACCEPTS=1,QUEUE=1``), which is how the
page model is run in several configurations. For every entry
``dv/scripts/run_models.sh`` generates the verifier, compiles it with
``-O2 -mcx16``, runs it for at most 300 s and prints the verdict and the state
count. The verifier output is kept in ``build-model/models/NAME/run.log``,
with the counterexample trace if there is one. The target fails on any error,
deadlock, unproved liveness property, time-out or output that it cannot
parse. Note that the verifier uses every core, so its run time depends on
what else the machine is doing.

Page and crossing model
-----------------------

The model contains these units and messages:

* The writer takes pages from the free-page buffer, writes one record per
  page (each record carries the link to the previous tail), closes the open
  crossing into the descriptor table and pushes it to the zone reader. The
  late-hit window is W = 0, so a crossing closes before the next strobe.
* The free-list manager pops list heads into the buffer as an issue and a
  later data return, and splices a freed chain onto the tail of one list with
  one link write. A list never gives up its last page.
* The zone reader walks closed crossings in order and reports an
  uncorrectable link.
* The trigger unit enqueues accepts (live, expired, queue overflow, resync),
  sends events in queue order with a page-by-page walk, and hands a freed
  chain to the free-list manager when the entry holds the duty to free it.
* The expiry engine takes crossings in order once they are older than L and
  finished by the zone reader. It splices, hands the descriptor over to the
  queue, or quarantines.
* Uncorrectable errors can hit a followed link (in a free list or a chain) or
  a descriptor.
* The resync sequence runs drain, rebuild and restart at the marked strobe.

Ghost state names the crossing and resync epoch whose records each page
holds, and the crossing that each accept was meant for.

The checks are:

* Every page is in exactly one of a free list (the buffer included), an open
  or closed chain, a queue entry that owns its free, a splice request, or the
  retired set. Free lists and chains are walked through their links.
* An event that is not flagged carries the records of the crossing that its
  accept named, and no event reads a page that is free or belongs to another
  crossing.
* Every accept is answered (liveness), and no state is stuck.
* Accepts are answered in accept order by construction, because the queue is
  a FIFO and overflows are counted on its newest entry.
* A message that the receiving unit does not expect (pop data into a full
  buffer, a splice of an empty chain, a descriptor that does not name the
  crossing that the zone reader or expiry engine expects, a bad link reported
  for a chain with no owner) is an error.

.. list-table:: Page model sizes
   :header-rows: 1

   * - Constant
     - Value
     - Stands for
   * - ``PAGES``
     - 4
     - pages in the store
   * - ``LISTS``
     - 2
     - free lists
   * - ``IDS``
     - 3
     - descriptor table entries (crossing id)
   * - ``NUMBERS``
     - 6
     - crossing numbers, one bit above the id
   * - ``LATENCY``
     - 1
     - L, so a crossing expires at age 2
   * - ``QUEUE``
     - 2
     - accept queue entries
   * - ``ACCEPTS``
     - 2
     - accepts in one run
   * - ``UPSETS``
     - 0
     - uncorrectable errors in one run
   * - ``RESYNCS``
     - 0
     - resyncs in one run

The full combination did not finish within the time limit, so the model runs
in four configurations, each adding one feature to the base:

.. list-table:: Page model runs
   :header-rows: 1

   * - Overrides
     - Adds
   * - none
     - two accepts in a two-entry queue: duplicates, hand-over to every
       entry, the descriptor overwritten before the head entry reads it
   * - ``ACCEPTS=2,QUEUE=1``
     - queue overflow
   * - ``ACCEPTS=1,QUEUE=1,UPSETS=1``
     - one uncorrectable link or descriptor: retire and quarantine
   * - ``ACCEPTS=1,QUEUE=1,RESYNCS=1``
     - one resync, at any point, with an accept

The page model leaves out the following:

* An uncorrectable error together with two accepts, or with a resync, in one
  run.
* Page fill. Every record takes a page, and the store-full drop is not
  modelled (the writer waits for a page). The writer pipeline model covers
  both.
* Bank arbitration and read latency of the zone reader, which walks a whole
  chain in one step because only an upset can change a closed chain while
  it is read.
* W above 0, the early close and late clusters.
* Correctable errors, the scrubber and pipelined events (one event is read at
  a time).

Writer pipeline model
---------------------

Every rule of this model is one clock cycle, in which the environment chooses
an input cluster (or none) and a bank held by a reader (or none). A close
request can come between cycles. Within the cycle the model:

#. grants one queued record write in every bank that no reader holds,
#. returns a pop that has been in flight for two cycles into the buffer,
#. reads the pointer cache for the cluster in stage 0 (sampled before the
   write-back),
#. in stage 1 takes a page if the tail page is full or absent (preferring a
   bank that is not held), queues the record, whose link is the page before
   the new tail, in its bank, and writes the cache back,
#. forwards the stage-1 result to stage 0 when both hold the same crossing,
#. issues a pop when the buffer has room and a list can spare a page,
#. closes a crossing whose close was requested once none of its writes is in
   either stage or in a bank queue.

Stage 1 stalls when the record's bank queue is full, and when it needs a page
and the buffer is empty while a pop is in flight or a list can still spare a
page. Only when no pop is in flight and every list is down to its last page
is the cluster dropped and the crossing flagged full. A closed chain returns
to the shorter list, which stands in for the zone reader and expiry.

At every write grant the model checks that the page belongs to the record's
crossing and that the slot is empty, and that the records of one page carry
the same link. At every close it walks the chain from the tail and checks
each record, the tail page fill of ((count - 1) mod 2) + 1, the page before
the tail, the head, and that clusters taken equal records written plus
clusters dropped. An invariant checks that every page has one owner.

.. list-table:: Writer model sizes
   :header-rows: 1

   * - Constant
     - Value
     - Stands for
   * - ``PAGES``
     - 4
     - pages, two per bank, one free list per bank at reset
   * - ``BANKS``
     - 2
     - banks
   * - ``SLOTS``
     - 2
     - records per page (4 in the design)
   * - ``CROSSINGS``
     - 2
     - open crossings in the pointer cache
   * - ``DEPTH``
     - 2
     - record queue entries per bank
   * - ``BUFFER``
     - 1
     - free-page buffer entries
   * - ``POP_CYCLES``
     - 2
     - pop latency
   * - ``RECORDS``
     - 4
     - clusters per crossing

The writer model leaves out the crossing counter, late clusters, the tick
mask and flags other than full, and reader bank requests other than the hold.
Two deliberate faults were used to confirm that its checks fire: without the
bypass two clusters get the same slot (record overwritten), and a close that waits
only for stage 0 precedes a pending write.

Results
-------

.. list-table:: Results of make model
   :header-rows: 1

   * - Run
     - Verdict
     - States
     - Time
   * - ``ak_pages``
     - pass
     - 2,152,495
     - 193 s
   * - ``ak_pages`` ``ACCEPTS=2,QUEUE=1``
     - pass
     - 586,420
     - 50 s
   * - ``ak_pages`` ``ACCEPTS=1,QUEUE=1,UPSETS=1``
     - pass
     - 1,909,754
     - 145 s
   * - ``ak_pages`` ``ACCEPTS=1,QUEUE=1,RESYNCS=1``
     - pass
     - 1,001,157
     - 54 s
   * - ``ak_wrpipe``
     - pass
     - 121,200
     - 8 s

The whole target took 9 minutes. The times were measured on an 8-core machine
that was running other builds at the same time, so on a busy machine the
first run comes closest to the limit.

Rules for the specification
---------------------------

Each rule below is one that the models needed. The first two and the sixth
come from counterexamples that the page model found. The sixth was found by
running the model with the plain close guard during a resync, which
deadlocks.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Directed test
   * - The expiry engine hands a crossing over only to live queue entries
       that hold no descriptor copy yet, and an entry that holds a copy does
       not wait for an open crossing. Without this a readout stalled for a
       full wrap of the 12-bit crossing number let the expiry of crossing
       n + 4096 overwrite the copy held for n, so the chain of n leaked and
       the event carried another crossing (counterexample).
     - Accept crossing n with records, hold ``ro_tready_i`` low for more than
       4,096 crossings, then release it. The event carries the records of n
       and every page returns to the free lists.
   * - A bad link that the trigger unit finds during a walk goes to the entry
       that holds the duty to free that chain, else to the expiry engine if it
       has not yet passed the crossing. If neither applies the expiry engine
       has already quarantined the chain and nothing is done
       (counterexample of the first model draft).
     - Double-bit upset in a chain link before the zone reader walks it, with
       an accept for the crossing queued behind a stalled event. The zone
       end marker and the event are flagged, the chain is quarantined once
       and never spliced.
   * - When the expiry engine reaches a crossing with live queued accepts it
       copies the descriptor into every matching entry, and only the newest
       one frees the chain. Events are read and sent one at a time in queue
       order, so the newest entry is sent last and the older entries have
       finished reading before the free.
     - L = 1,000, accepts A and B for crossing n at ages 990 and 991 behind
       a stalled event. Hold the readout until n + 1024 has closed. A and B
       both carry every record of n, and the chain is freed once, after B.
   * - An entry that holds the duty to free and whose own walk was cut by an
       uncorrectable link quarantines the chain instead of splicing it.
     - Upset a chain link after the zone read, with two accepts for the
       crossing. Both events are flagged and no free list receives the chain.
   * - The writer closes crossing n, which writes descriptor entry
       n mod 1,024, only after the expiry engine has passed crossing n − 1,024.
     - Hold every zone output not ready for longer than 1,024 crossings,
       then release. No descriptor is overwritten before its crossing
       expires, and every zone end marker arrives.
   * - During a resync a crossing whose descriptor entry is still held (the
       expiry engine is frozen) is pushed to the zone reader without a
       descriptor write. The rebuild reclaims its pages. Otherwise the close
       waits for a frozen engine and the resync never finishes
       (counterexample).
     - Resync while the zone outputs are stalled and the zone reader is
       several crossings behind. The resync completes and every page is free
       after it.
   * - A pop whose link read is uncorrectable still moves the head page into
       the buffer, because its number came from the head register. The rest
       of the list is retired, and the list takes no pop and no splice until
       the next resync. A free with every list retired quarantines the chain.
     - Upset the link of a free-list head. The pop retires the rest of the
       list, the counter shows the retired pages, and the next resync
       restores all 4,096 pages.
   * - An expired descriptor (spliced, handed over or quarantined) answers
       every later read as expired, so a queued accept for a quarantined
       crossing gets an empty event, flagged expired, or uncorrectable when
       the descriptor itself cannot be read.
     - Upset the descriptor of a crossing with a queued accept. The event is
       empty and flagged uncorrectable, and the chain is neither spliced nor
       handed over.
   * - Resync: from the drain on, queued accepts that are not being read
       become empty resync events and frees by queue entries are dropped. The
       free-list manager issues no new pop. The rebuild waits until the
       writer has closed, the zone reader has no closed crossing left, the
       event in progress has been sent, no pop is in flight and no splice
       request is pending.
     - Resync in mid-event with two accepts queued, one of which holds the
       duty to free. Every later accept is answered, and the page count after
       the rebuild is 4,096.
   * - After the restart at the marked strobe, an accept is live only if its
       crossing is not older than the restarted expiry pointer, so an accept
       naming a crossing from before the restart is answered as expired.
     - Accept crossing ids 1,021 to 1,023 in the first crossing after the
       restart. Each gets an empty event flagged expired, and the queue
       does not wait for those crossings.
   * - The writer pipeline reads the pointer cache in the cycle in which the
       cluster enters the modify stage and forwards the modify stage's result
       when both stages hold the same crossing. Stalls hold both stages.
     - Back-to-back clusters of one crossing across a page boundary while
       the next page's bank is held by the zone reader. The records are in
       order and the link of the new page names the previous tail.
   * - The writer stalls while a pop is in flight or a list can still spare a
       page, and drops a cluster and flags the crossing full only when the
       buffer is empty, no pop is in flight and every list is down to its
       last page.
     - Fill the store until every list is at its last page, with pages
       being freed in the same cycles. No cluster is dropped while a pop is
       in flight, and the first drop sets the full flag.
   * - A crossing closes only when none of its records is in the pipeline or
       a bank queue.
     - Close request on the cycle after the last cluster of a crossing whose
       bank is held. The descriptor count equals the records stored.
