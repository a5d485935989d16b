=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added cases R13 to
R16. Every case below held for the plan, and the plan and the interface
reference were changed as stated. The last column names the test or run that
covers the case, or says that none does yet.

============ ================================================ ======== ==================================================== ====================================
Case         Failing case                                     Severity Fix                                                  Covered by
============ ================================================ ======== ==================================================== ====================================
R1           A frame for crossing n ends after strobe n+1,    high     Early close when every enabled link is complete      not yet covered
             so with a short window every crossing closed              through n, latest close at tick n+W+1, and a stated
             before its on-time hits arrived.                          transport delay.
R2           The page link is known only after a page's       high     Descriptors carry the page before the tail, and a    not yet covered
             first read, so short tail pages stalled the               zone FIFO takes an end marker and a record in one
             walk and end markers missed the latency target.           cycle.
R3           A table swap at the next tick split one          medium   The swap names a first crossing S, each cluster      not yet covered
             crossing's clusters between two tables.                   picks its copy by its own crossing, and writes to
                                                                       the old copy wait until S-1 has closed.
R4           An accept at age L-1 was still being enqueued    high     Liveness is decided in the expiry engine's stage     not yet covered
             when its crossing expired, so its event carried           with a bypass, and expiry is at age L+1.
             another crossing's records.
R5           A frame-end token updated a link's pointer       medium   Tokens pass through the selection pipeline in link   not yet covered
             while its last cluster was still in the                   order, and pointers change where ticks are inserted.
             merger, so that cluster was late and unflagged.
R6           An event header took its flags from the          high     Event records carry their own ECC flags, and the     not yet covered
             descriptor, so an uncorrectable record found              trailer's flags are authoritative.
             later went out unflagged.
R7           A double-bit upset in a free-list link made a    high     No ownership move follows an uncorrectable link or   not yet covered
             pop hand a live page to a second crossing.                descriptor. The list or chain is retired and
                                                                       reclaimed at resync.
R8           During resync the expiry engine spliced chains   high     The expiry engine and queue frees are frozen from    not yet covered
             onto rebuilt lists and later handed one page              the drain on, and every crossing pointer restarts
             to two crossings.                                         with the counter.
R9           The descriptor's fields came to 76 bits.         medium   The descriptor keeps two crossing bits and one       descriptor layout in
                                                                       incomplete flag, and the mask goes to the error log. ``ak_pdc_defs.vh``, lint
R10          Pages in the writer's free-page buffer were in   medium   The buffer is the head of the free list.             not yet covered
             no list, chain or readout, so the ownership
             property failed after the sweep.
R11          A table write in the first cycle after reset     medium   Table accesses wait while the sweep runs.            not yet covered
             was overwritten by the initialization sweep.
R12          The budgets used 9 clusters per crossing where   medium   Budgets and the throughput run use 10.1 clusters     not yet covered
             the target load gives 10.1.                               per crossing.
R13          One lost frame left its link's completion        high     A range token moves the pointer to the end of its    not yet covered
             pointer behind for good, so every later                   range, and pointers are reloaded at link enable and
             crossing was flagged incomplete.                          resync. The recovery test fails on a flag on an
                                                                       unaffected crossing.
R14          A lasting time-stamp slip was flagged once and   high     The parser keeps an expected crossing per link and   not yet covered
             then stored every hit one crossing late with              flags the reported and expected crossings of every
             no flag.                                                  frame until the link is adopted again.
R15          The older of two accepts for one crossing met    high     The expiry engine copies the descriptor into every   not yet covered
             a reused descriptor entry and got an empty                matching queue entry, and the newest one frees the
             event.                                                    chain.
R16          Synthesis merges the three copies of a           high     The copies carry keep attributes, and a synthesis    not yet covered
             triplicated register, so one upset changes a              check counts their flip-flops.
             configuration bit for good.
============ ================================================ ======== ==================================================== ====================================
