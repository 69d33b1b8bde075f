Bergenia-ZF architecture notes
==============================

The engine turns channel estimates H into zero-forcing weights
W = H^H (H H^H + sigma^2 I)^-1 for every subband of up to four carriers.
A single complex MAC array does the Gram, series and product work of every
carrier, and the rest of the block exists to keep that array busy and to keep
the carriers apart.
These notes describe the units and how a subband moves through them.
What is visible at the ports and registers is specified in
``doc/interface.rst``.

Block diagram
-------------

.. code-block:: text

                 AXI4-Lite                               slot strobe
                     |                                        |
               +-----------+   rings, config   +-----------+  |  +---------+
               | bzf_regs  |------------------>| bzf_sched |<-+->| bzf_wr  |--> bank_sel
               +-----------+<------------------+-----------+     +---------+
                  events        fills |  admit G, chol, P   ^ records  |  ^
                                      v                     |          |  | W beats
               +-----------+  rows  +-------------+         |          |  |
  AXI4 AR/R -->| bzf_fetch |------->| bzf_scratch |<----+   |     AXI4 AW/W/B
               +-----------+        | H and aux   |     |   |             |
                                    +-------------+     |   |       +-----------+
                                       |       ^        |   +-------| bzf_prod  |
                                       v       |        |           +-----------+
               +----------+  A'  +---------+   |   +---------+            ^
               | bzf_gram |----->| bzf_dom |---+-->| bzf_chol|            |
               +----------+      +---------+       +---------+            |
                    |                 | series                            |
                    |                 v                                   |
                    |            +---------+                              |
                    |            | bzf_neu |                              |
                    |            +---------+                              |
                    v                 v                                   |
               +--------------------------------------------------------------+
               |        bzf_array: L complex MAC lanes, adder tree            |
               +--------------------------------------------------------------+
                              bzf_recip serves dom, neu, chol and prod

Builds
------

Both builds share every RTL file. The build's file list (``rtl/bzf_large.f``
or ``rtl/bzf_small.f``) picks one configuration package, and every size
follows from it in ``bzf_pkg``.

============================= ========= =========
Item                          large     small
============================= ========= =========
antennas, layers, carriers    64, 16, 4 32, 8, 2
array lanes                   64        16
Gram issue cycles             136       72
series step issue cycles      64        32
product issue cycles          256       128
three-term array issue        520       264
contexts                      16        8
============================= ========= =========

Subband flow
------------

A job refreshes every subband of one carrier. The scheduler copies the
descriptor into one of the carrier's two job slots, validates it, and then
asks the fetch unit to fill the carrier's free contexts with the next
subbands. Each subband then moves through these stages, carrying a token
with its carrier, job slot, context, subband index and age:

#. Fetch reads the subband's H (16-beat bursts) and its exponent byte, and
   writes each H row to the context once its beats are in.
#. The scheduler admits a fetched subband to the G stage by the weighted
   deficit rule.
#. Gram forms the Hermitian half of H H^H on the array in tree mode, adds
   sigma^2, equilibrates and rounds A' and hands its K rows to dom.
#. Dom forms the row sums, picks the path and term count by exact integer
   compares, and reports r. Series subbands go on to neu. Exact subbands
   leave A' in their own context and wait there for chol.
#. Neu forms X_1 by diagonal scaling and runs steps 2 to N on the array in
   lane mode. Chol factors A' = L D L^H and forms the inverse. Either writes
   X into the context's aux area.
#. Prod runs the product H^H X on the array in lane mode, normalizes every
   layer column to the carrier's target power and rounds to 16 bits.
#. Wr writes W, the output exponent and the status record, and flips the
   carrier's bank select at the first slot strobe after the job is done.

A stage holds a subband only while it works on it. A subband that waits for
something that belongs to its carrier (chol, the previous job's flip) waits
in its carrier's own context, never in a shared stage, so one carrier cannot
block another.

Array sharing
-------------

The array has three clients (gram, neu and prod). Each client builds its own
operands, reads its own data, and gets its results back by client and tag.
At every pass boundary the array grants the requesting client whose subband
is oldest. A dependent pass (series step j + 1 after step j) is requested
only when its operands are written back, and the passes of the other two
stages fill that gap. The array stops issuing while a lane holding register
is full, and the product pass is requested only while the writer has room
for the whole subband of W, so a stalled AXI write channel holds back only
product passes.

Scratchpad
----------

Carrier c owns contexts 4c to 4c + 3. A context holds the subband's H (one
whole row per word, single-port macros, so a fetch row write takes the port
for one cycle and the reading client inserts a bubble) and an aux area of K
words of K entries. The aux area holds A' by rows for the exact path and X by
columns for the product. The RAM wrapper builds arrays over 4,096 bits from
the ASAP7 fakeram macros and smaller ones from flops.

Numerics
--------

H enters as 16-bit mantissas with a per-subband exponent. Gram sums are exact
wide integers, and sigma^2 is aligned to their scale before it is added.
Equilibration scales index i by 2^-t_i so that every diagonal of A' lies in
[2^15, 2^17), which keeps a weak layer's diagonal at full precision when the
layer powers differ by tens of dB. The truncated series on A' equals the
truncated series on A term by term, so the specified truncation bound holds.
The product applies the row scales as lane shifts, and the column scales are
absorbed by the layer normalization. Rounding is to nearest, ties away from
zero, everywhere.

Internal interfaces
-------------------

Every unit interface is a valid/ready pair or a one-cycle pulse, with packed
structs from ``bzf_pkg``. The most important rules are:

* Fill requests carry a context, carrier, job slot and subband. Fetch
  answers each with exactly one fill done (with a cause when a burst failed
  the window check, an error response came back or the job was aborted).
* Gram sends A' as K full rows, dom sends the rows on to neu or writes them
  into the context, and then pulses its decision to the scheduler.
* Neu and chol write X by columns into the context and pulse done. The
  scheduler then dispatches the subband to prod, oldest first.
* Prod sends W beats to wr in memory order with the record fields on the
  last beat, and pulses done once it has finished reading the context.
* The scheduler sends a record without weights for every subband of an
  aborted job that never reaches prod. Wr turns a subband of an aborted job
  that reaches it into a stale record. Wr counts the records and write
  responses of each job slot and reports the job's end, which is the only
  event that frees a job slot.

Array and reciprocal latencies
------------------------------

A lane result of the array is offered 6 cycles after the issue that carries
``last``, and a tree result 5 + log2 L cycles after it (11 in the large
build, 9 in the small). The reciprocal unit answers 18 cycles after it takes
a request. Both latencies are fixed for a build, but no client counts on
them: every client matches its answers by valid and tag, so either unit can
be pipelined further without touching its clients.

Reciprocal unit
---------------

The unit normalizes x = mant x 2^exp with a leading-one detect to
f x 2^E with f in [1, 2). For 1/sqrt(x) with an odd E it works on g = 2f,
otherwise on g = f. A 10-bit seed comes from one of three 64-entry tables
(1/x, 1/sqrt(x) for even and for odd E), indexed by the six fraction bits
below the leading one. Each entry is round(2^10 x 2 / (a + b)), or
round(2^10 x 2 / (sqrt(a) + sqrt(b))), for the entry's interval [a, b) of g.
The tables are the only generated RTL (``rtl/recip/bzf_recip_table.sv``,
written by ``scripts/gen_recip_table.py``).

Two Newton-Raphson steps follow, each as y' = y - c y d with d = e - 1,
where e = g y and c = 1 for 1/x, and e = (g y) y and c = 1/2 for
1/sqrt(x). The first step truncates g y0 to 19 fraction bits, d to 19 bits
and y1 to 17 bits, the second truncates g y1 to 26 fraction bits, d to 30
bits and y2 to 26 bits. y2 is rounded half up to 18 bits, and a carry out
of the rounding sets the mantissa to 2^17 and raises the exponent by one.
The result exponent is -E - 18 for 1/x and -floor(E/2) - 18 for 1/sqrt(x).
Over every normalized mantissa the largest relative error is 2^-17.99 for
1/x and for 1/sqrt(x) with an odd exponent, and 2^-18.49 with an even one
(``make unit-recip-<build>``).

Exact path
----------

Chol keeps two subbands in flight, each with its own working storage and
sequencer, and shares one datapath of eight complex MACs with an adder tree
between them, so the pivot reciprocal of one subband is hidden by work on
the other. It factors A' = L D L^H column by column, forming each pivot one
column early from a partial sum, then builds X = L^-H D^-1 L^-1 by back
substitution from the last column and scales it to one block exponent
before it writes X by columns. With A' normalized by 2^-17, U = L D and the
pivots are held in Q1.30, L in Q10.22, X in a 48-bit fixed point chosen per
subband, and the sums in wide accumulators.

Admission accounting
--------------------

Each carrier has a signed deficit for the array and another for the exact
path. On every array issue cycle each backlogged carrier gains its share.
Admission to the Gram stage charges the admitted carrier COST_TERMS4 times
the sum of the backlogged shares, and the path decision refunds the passes
that the subband will not issue (the series steps it does not need, or all
three on the exact path). A product pass that is charged and will never
issue is returned to its carrier as soon as that is known: when chol
reports the subband singular, or when the job is aborted (deadline, window,
bus or disable) before prod takes the subband. Every context keeps an owed
bit from its admission until prod takes it or its pass is returned. A
context whose pass is due raises a pending bit, and the pending bits are
served one a cycle, lowest context first, through the admission's skip
port, so several returns known in one cycle are each made exactly once
within NUM_CTX cycles. A context is not filled again while it owes a pass,
because the return reads the share sum and epoch that the context kept at
admission. A carrier that stops being backlogged has its
deficit cleared, and a carrier that joins again starts at the lowest
deficit of the carriers that stay backlogged. Every admitted subband keeps
the number of clears its carrier's deficit had seen at admission, and a
refund whose number no longer matches is dropped, because the cleared
deficit has already forgiven that charge. The pick is the backlogged carrier
with the largest deficit, ties round robin, and a carrier with share 0 is
picked only when no other carrier is backlogged. The exact path uses the
same rule with a unit cost per chol admission and no refunds.
