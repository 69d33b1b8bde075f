Bergenia-ZF architecture notes
==============================

The engine turns channel estimates H into zero-forcing weights
W = H^H (H H^H + sigma^2 I)^-1 for every subband of up to four carriers.
A single complex MAC array does the Gram, series and product work of every
carrier, and the rest of the block exists to keep that array busy and to keep
the carriers apart.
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
stages fill that gap. The product pass is requested only while the writer
has room for the whole subband of W, so a stalled AXI write channel holds
back only product passes.

The issue ready comes from a register. The array takes an issue whenever its
skid register is empty, and a lane-mode last that finds a lane result still
in flight or in the lane holding register waits there until the holding
register is free, because that register is the only place its sums can go.
The ready is low while the skid register holds the issue. Every other issue
goes straight to the lanes.

Channel estimate reader
-----------------------

``bzf_fetch`` keeps one fill entry per context, assembles the H rows from the
read beats, writes each row to the scratchpad and reports every finished
fill to the scheduler. ``bzf_fetch_issue`` picks the next burst (the oldest
fill of each carrier, round robin between carriers), forms its address,
checks it against the job's and the carrier's window in two registered
steps, and issues it on the read address channel. The two share
``bzf_fetch_pkg`` for the step count and the entry of the burst order FIFO.

Scratchpad
----------

Carrier c owns contexts 4c to 4c + 3. A context holds the subband's H (one
whole row per word, single-port macros, so a fetch row write takes the port
for one cycle and the reading client inserts a bubble) and an aux area of K
words of K entries. The aux area holds A' by rows for the exact path and X by
columns for the product. The RAM wrapper builds arrays over 4,096 bits from
the ASAP7 fakeram macros and smaller ones from flops.

Both ports grant from registers. Each grant is picked from the requests of
the cycle before (the lowest requesting client on the H port, round robin on
the aux port), so a request to an idle port waits one cycle and a client
that keeps requesting keeps its grant. A grant that meets no request is
unused, and clients take a grant only with their own request. The fetch row
write is registered and takes the H port one cycle after fetch offers it,
and the grant of that cycle is withheld. Read data follows the grant by one
cycle.

The write valid is registered twice. One copy drives the write and chip
enables of every H macro, and the other only selects between the write and
the read address, so that the address does not wait on the enable net. In
the large build that net reaches 11 macros, and sharing it left the address
152 ps short of the clock (``make run-synth TOP=bzf_scratch BUILD=large``).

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
structs from ``bzf_pkg``. Every unit boundary is to be registered on at
least one side, so that the port budgets of ``syn/bzf_top.sdc`` hold for each
unit laid out alone. ``make border-<build>`` checks this on a netlist that
keeps the units whole (``verification.rst`` has what it finds). The most
important rules are:

* Fill requests carry a context, carrier, job slot and subband. Fetch
  answers each with exactly one fill done (with a cause when a burst failed
  the window check, an error response came back or the job was aborted).
  Fetch also pulses a read failure bit per carrier and job slot from a flop,
  in the cycle after the failing check or R beat, and the job slots abort
  the job on it without waiting for the fill done.
* The scheduler offers subbands to gram, chol and prod from registers of
  one entry. When the job of an offered subband is aborted before the stage
  takes it, the offer is withdrawn at the next edge, the context becomes
  stale and the scheduler sends its record. A subband withdrawn from chol
  is also completed by the scheduler, as if chol had reported it done.
  These are the only cases in which a valid falls without its ready.
  Subbands that gram, dom, neu, chol or prod already holds at the abort run
  out there.
* Gram sends A' as K full rows, dom sends the rows on to neu or writes them
  into the context, and then pulses its decision to the scheduler.
* Neu and chol write X by columns into the context and pulse done. The
  scheduler then dispatches the subband to prod, oldest first.
* Prod sends W beats to wr in memory order with the record fields on the
  last beat, and pulses done once it has finished reading the context. Each
  beat carries its own subband and record fields through prod's output
  FIFO, and the record fields are zero on every beat but the last.
* The scheduler sends a record without weights for every subband of an
  aborted job that never reaches prod. Wr turns a subband of an aborted job
  that reaches it into a stale record. Wr counts the records and write
  responses of each job slot and reports the job's end, which is the only
  event that frees a job slot.

Dom's decision pulse is registered in dom, because the scheduler decodes it
further:

* The pulse is a flop set on the cycle that dom enters its done state, so
  the scheduler sees the decision with the same latency as when it was
  decoded from the state, and the refund and epoch rules are unchanged.
* The scheduler registers the decision fields in every cycle, not on the
  pulse, and uses them only in the cycle after it. An enable would load the
  pulse with every bit of the fields, and the netlist that the border check
  times has no buffers on such a net.

Chol's done pulse and its subband and singular flag leave ``bzf_chol_arb``
from registers as well. The arbitration loads them in the cycle it
acknowledges the slot, so the pulse reaches the scheduler a cycle later than
a decode of the slots' states would, with the same meaning.

The window commit leaves regs from a flop one cycle after the WIN_COMMIT
write, and the current window loads on that pulse. Fetch and wr therefore
see the pulse in the last cycle of the old window, as they did when it was
decoded from the write, and the specification applies a WIN_COMMIT write one
cycle later than a register write of the same cycle. No register write fires
in the cycle of the pulse, because the commit's write response is still
pending, so the window that is loaded is the shadow as the commit found it.
STATUS.window quiescent is held low in that cycle, because fetch and wr
count the bursts issued before the commit only from the next cycle.

Every array select stays within its bounds by construction, in every cycle,
whether or not its value is used. Where an index can hold a value past the
last entry, the table covers every value of the index (the gram pair tables),
the select reads a vector padded with zero entries (the array's client
vectors, the RAM wrapper's bank rows, gram's row segments and the register
record's results), or the index is clamped (the flop RAM of the wrapper). A
write through such an index goes by decode (the scheduler's record pick).
Each of these indices has an assertion that it is in range whenever its
value is used.

The reference of the equivalence flow also reported reads whose index was
in range by its width. Gram's normalization took its pair index as a choice
between the step's pairs and the slot number, and the reference split that
read at the slot offset into one that could pass the end of the pair table.
The scheduler's product candidate read its age through the joined carrier
and context index. The pair index now comes from the step alone, and the age
is read from the carrier's own four contexts, so neither finding remains.
The lane reads of ``bzf_chol_store`` took their index as chunk * LANES +
lane. They now decode the chunk, and each lane reads its entry at a
constant index, so the reference writer reports no read of the large chol
slot either. The chunk has an assertion that it is in range.

The writer also reported an x constant in ``bzf_chol_pivot`` and in the
sequencer of ``bzf_chol_slot``. A register that two arms of a case (or of an
if chain) load, and that no final arm loads, is written as a multiplexer of
those arms with x as its unselected input, behind the hold of the register.
The pivot now loads its pivot and singular flag by an enable and a select of
their own, and the slot clears such registers in its unused state code and
closes the pivot wait's last branch. No chol part leaves an x in the
reference of either build, so every proof compares with x of the reference
free.

Array and reciprocal latencies
------------------------------

A lane result of the array is offered 7 cycles after the issue that carries
``last``, and a tree result 8 + log2 L cycles after it (14 in the large
build, 12 in the small). The reciprocal unit answers 18 cycles after it takes
a request. Its ready comes from a register and is picked round robin from the
requests of the cycle before, so a request waits at least one cycle and a
client that keeps requesting alone is taken every cycle. A client that is
picked in a cycle where it no longer requests leaves that cycle unused. Both
latencies are fixed for a build, but no client counts on them: every client
matches its answers by valid and tag, so either unit can be pipelined further
without touching its clients.

MAC array
---------

Each lane registers its operands, codes the multiplier operand into radix-4
Booth digits on the way in, and keeps a separate copy for the real and the
imaginary part of the product. The Booth rows of both real products of a part
(with the digits of the subtracted one negated) go through one carry-save
tree (``bzf_array_csa``, which the series unit uses too), so the product
stage has no carry chain, and the next stage adds the sum and carry words. Rows are not sign extended. Each row carries the
complement of its sign one bit above, and a constant in the correction word
takes the excess back.

The adder tree keeps every partial sum as a sum and carry word pair. Level 1
pairs two products, each later level compresses two pairs into one, and the
root pair is added in two half-width steps. Every accumulator adds in two
halves with the carry kept apart and settles the carry in two steps of a
quarter of the width, one cycle after the accumulate. We split the adds in
this way because synthesis builds adders as ripple chains wherever its
estimate of the layout allows, and a full-width chain does not meet the
netlist timing at 400 MHz.

A tree accumulator clears its whole sum on ``first``, so the tree registers
one copy of ``first`` for each of the two accumulators beside its output
control. The output control keeps its own copy for the result registers.

Gram unit
---------

``bzf_gram`` holds the state machine, the result collection and the raw
store of the Hermitian half, and four modules do the rest:

=================== ==========================================================
Module              Work
=================== ==========================================================
``bzf_gram_sigma``  aligns the carrier's sigma^2 to the scale of the Gram sums
``bzf_gram_issue``  reads the H rows against FIFO credits and issues the pairs
``bzf_gram_scale``  equilibration shifts t_i from the diagonal bit lengths
``bzf_gram_norm``   normalizes four entries a cycle into the rows of A'
=================== ==========================================================

Series unit
-----------

``bzf_neu`` holds A', D^-1, both X buffers, the issue of the series steps and
the subband sequence. ``bzf_neu_vform`` forms V = delta - E X for one column
group, from a lane result or, for X_1, from E times D^-1. ``bzf_neu_exp``
finds the block exponent of each new X column, and ``bzf_neu_sweep`` scales V
by D^-1, rounds and saturates it into the next X, one row a cycle. Both
multiplies by a D^-1 mantissa use ``bzf_neu_mul``, which leaves the product
as a sum and carry word. ``bzf_neu_limit`` gives the exponent its row
limits, one row a cycle as the reciprocals come back.

A row of A' from dom is held in a row register and written into E the
cycle after neu takes it, where the imaginary part is negated and the
diagonal cleared. The negation is an 18-bit carry chain and is kept away
from the row port for that reason. The diagonal goes straight to its
register, so the reciprocal requests leave as before, and nothing reads E
before the reciprocals of every row are back. The row port takes rows at
the same rate, so no port of neu sees the extra cycle.

``bzf_neu_vform`` keeps the row that takes the delta term of each column as
a one-hot register, set with the column. The subtraction of V then starts
from a register and a single gate, with no compare of row numbers ahead of
its borrow chain.

The exponent is chosen from V before the sweep forms any product. A part of V
with bit length b times an 18-bit D^-1 mantissa has b + 17 or b + 18 bits,
and the shift of b + 1 that suits both would leave every column whose largest
product has b + 17 bits one bit short of the mantissa. Where sigma^2
dominates, the diagonal of V lies at or just above a power of two, and under
that shift every column of the two directed series cases of the verification
notes peaked below 2^16.

We tell the two cases apart by the 12 leading bits L of the part
(``LEAD_W``). The row's limit is the quotient floor((2^29 - 2^11 - 1) / d)
for its D^-1 mantissa d, and a part with L + 1 at or below the limit has a
product that rounds to at most 2^17 - 1 at a shift of b. Every other part,
and every part shorter than 12 bits, takes the shift of b + 1. The limit
comes from a restoring division of 12 steps, one step a cycle after the
answer is registered, so the limit of a row is ready 13 cycles after its
reciprocal. The exponent first reads the limits more than K cycles after the
last reciprocal, because the X_1 fill waits for all of them, and an assertion
checks that no division is in flight when a V is written.

The largest part of a column then lies in [2^16, 2^17), unless the part that
sets the exponent has L equal to the limit or is shorter than 12 bits. In the
first case the product can lie within 2^-11 below 2^17 and still fit, and
the column peaks between 2^16 - 32 and 2^16. The second does not arise. A part sets the
exponent only if its product reaches that of the diagonal part, which carries
the delta term 2^-xe, and because every diagonal of A' is a positive integer
that takes some 16 bits or more in any row.

The sweep has 12 stages: operands with the mantissa coded into Booth
digits, the carry-save product, the product in three carry steps of 23 bits,
a delay, the shift amount, the rounding add in three steps, a shift by
multiples of eight, and the fine shift with saturation. The shift amount
stage must read the new column exponent for the first row of a group and
the old one for the last row of the group before, so its place is tied to
the six stages of the exponent pipeline.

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

A slot (``bzf_chol_slot``) contains the sequencer and the working storage
(``bzf_chol_store``), the pivot unit (``bzf_chol_pivot``), the scaling of U
into L (``bzf_chol_scale``), the refined pivot reciprocals
(``bzf_chol_recips``) and the output scaling (``bzf_chol_out``). The MAC
(``bzf_chol_mac``) and the writeback (``bzf_chol_wb``) are shared. The
arbitration (``bzf_chol_arb``) takes subbands in and reports them, and
passes MAC issues, aux requests and reciprocal requests from the slots to
the MAC and the unit ports, older slot first, with an order of its own on
the MAC. ``bzf_chol`` itself only wires these parts together.

Layout by submodules
~~~~~~~~~~~~~~~~~~~~

The large chol is about 617,000 cells after synthesis
(``make run-synth TOP=bzf_chol BUILD=large``), and the small one
(338,000 cells) already took 10 GB of layout
(``make pnr-bzf_chol-small``), so the large chol is laid out by submodules
within what a layout run may take on the build machine. ``make pnr`` runs one slot, which serves both slot instances, the
arbitration, the MAC and the writeback, each from the same
``syn/pnr/config.mk`` and SDC as every other unit. The small chol is laid
out whole.

A submodule run gives every port the SDC's budget of a fifth of the period,
so a path between two submodules is covered only where one side of the
boundary is a register. Every boundary between the parts has one, and
``make border-large``, which keeps the parts whole in the large build's
kept netlist, checks every input bit of each part:

============================================================ ================================================
Signals                                                      Register
============================================================ ================================================
issue request and fields, lane operands, slot to arbitration arbitration stage registers (inputs)
aux requests, idle, done, slot to arbitration                arbitration stage registers (inputs)
reciprocal request, slot through arbitration to the port     pivot unit request registers (slot outputs)
grants, start, acknowledge, read data, arbitration to slot   arbitration output registers
writeback strobes, arbitration to slot                       slot input stage (inputs)
pivots, entries and strobes, writeback to slot               writeback stage registers (outputs)
writeback strobes, writeback to arbitration                  writeback stage registers (outputs)
lane operands and issue fields, arbitration to MAC           MAC operand and control registers (inputs)
lookup and result fields, MAC to slots and WB                MAC control and result registers (outputs)
start value, writeback to MAC                                writeback start-value register (output)
A' entry of the start value, slot to writeback               writeback start-value register, after its select
diagonal entry, slot to writeback                            writeback stage register, after its select
1/d of the lookup column, slot to writeback                  ``bzf_chol_recips`` output register
============================================================ ================================================

The writeback selects the slot of a lookup itself, and the arbitration
decodes the writeback strobes for each slot, so that ``bzf_chol`` holds no
logic.

The reciprocal request is the only path through the arbitration from one
port to another. The arbitration's run times it against both port budgets,
which leaves 1,450 ps for the select.

Because the arbitration registers both sides, a slot learns of a grant a
cycle after its request was captured. The slot's protocol is unchanged, and
the arbitration works around the delay as follows:

* MAC issues are granted as credits. Each slot has a queue of the stage
  register and two places, and a grant is given only where the chunk it
  takes can move into the queue. A dot product of two chunks starts only
  when its second chunk is queued or is being taken, and the MAC stays with
  the slot until the last chunk, because the accumulator needs the chunks on
  consecutive cycles. The stage goes straight to the MAC when the queue is
  empty, so an issue reaches the MAC operand registers one cycle later than
  before.
* A head that the loop of its slot waits on goes to the MAC first. These
  are d_0, the partial and row j+1 of a column of the factorization, and
  the diagonal and row j+1 of a column of the inverse. Then a head of the
  factorization goes ahead of the other slot's inverse, and the older slot
  breaks ties. The factorization uses the MAC in short bursts between
  pivots, and the order drives the two slots apart until the inverse of
  one, which needs the MAC most, runs beside the factorization of the
  other. Under age order alone, or with the slots taking turns, they stayed
  close and met in their inverses. An eligible head waits at most for one
  column of the other slot (2K cycles).
* Reads are offered to the port from the stage register, and the slot is
  granted a cycle after the port grant. The two captures that follow still
  show the granted request and are not offered. A slot reads A' as words 0
  to K-1, so after the first read the arbitration offers the rest from a
  counter of its own.
* The pivot unit holds a reciprocal request in flops, and the arbitration
  passes it to the port through its select, because the request lies on the
  loop of the factorization. The slot is made ready a cycle after the port
  took the request, which is not offered again until the slot has dropped
  it.
* Writes of X are granted as soon as they are captured and wait in a queue
  of three for the port. A slot granted column w < K-1 offers column w+1 in
  the next cycle, so that grant is given ahead wherever the queue will have
  room, and X leaves a slot at up to a word a cycle. A subband is reported
  only once its writes have left the queue.
* A slot is free for a new subband in the cycle its acknowledge goes out.

Assertions in ``bzf_chol_arb`` check that each grant meets a request, that
a slot is granted exactly the read the port took or the write that was
queued for it, that no queue overflows and that no eligible MAC issue waits
more than 2K cycles.

The slot's write inputs from the writeback (entries, pivots and strobes) go
straight into a stage of flops in the slot. Laid out alone, the slot sees its
inputs with the SDC's minimum input delay of 20 ps against a clock tree
latency of about 360 ps, so every input that reaches a flop needs that much
hold delay. Before the stage, the hold repair of
``make pnr-bzf_chol_slot-large`` added about 171,000 buffers on
the slot's inputs, and they took the setup slack of the inputs that went on
through logic (a written X entry into the maximum of the output scaling
missed WC setup by 54 ps). The port delays of the SDC are unchanged.

The arbitration has the same hazard on nearly all of its inputs, which go
straight into flops, and it has far fewer cells than inputs to delay. Its
run therefore has a core utilization of 20% and repeats the hold repair
after the clock tree up to three times (``HOLD_REPAIR_PASSES`` in
``syn/pnr/config.mk``), because each pass stops at a buffer count equal to
the cells it started with. Synthesis gives the part 28,191 cells, and the
routed part has 112,315, of which 72,268 are hold buffers and 7,107 port
buffers.

Each part was laid out once on the RTL of this split, with every net
routed, no router DRC violation and the routed netlist proved equal to its
RTL. Slacks are in picoseconds after routing:

=================== ======= ============ ======== ======= ======== ======= ===================================
Part                Cells   Area (um2)   WC setup WC hold BC setup BC hold Measured by
=================== ======= ============ ======== ======= ======== ======= ===================================
``bzf_chol_slot``   398,768 45,656       202      70      894      7       ``make pnr-bzf_chol_slot-large``
``bzf_chol_arb``    112,315 12,482       802      72      1,150    9       ``make pnr-bzf_chol_arb-large``
``bzf_chol_mac``    232,692 26,915       180      76      1,125    11      ``make pnr-bzf_chol_mac-large``
``bzf_chol_wb``     3,052   274          685      74      1,350    13      ``make pnr-bzf_chol_wb-large``
=================== ======= ============ ======== ======= ======== ======= ===================================

Before the input stage the slot had 439,979 cells and missed WC setup by
54 ps. The runs took 44, 5, 11 and 1 minutes, in at most 5.8 GB. The whole
large chol has not been laid out in one run.

The slot, the arbitration, the MAC, the pivot and the scaling changed
after these runs (the reciprocal request, the drain of the inverse, the
order on the MAC, the write stream, the register copies of the timing
fixes and the lane selects from flops). All four parts were laid out again
on the present RTL, every run passing, by the ``make pnr`` whose table
README gives under Measured results. Their synthesis on the present tree (``make run-synth TOP=<part> BUILD=<build>``)
gives:

=================== ============= =============== =======
Part                Netlist slack Layout estimate Cells
=================== ============= =============== =======
``bzf_chol_arb``    545 ps        80 ps           31,115
``bzf_chol_slot``   71 ps         4 ps            237,314
``bzf_chol``        89 ps         6 ps            768,022
``bzf_chol`` small  177 ps        13 ps           484,735
=================== ============= =============== =======

The worst netlist path of the whole chol ran from the slot's sequencer
through the lane operand select to the arbitration's issue stage (-216 ps
with the timing fixes of the MAC and the scaling in place). The lane
selects of the slot's store (one copy per lane), the column select of its
reciprocal read and the clamp select of the pivot unit are now flops loaded
from the next state, so no state decode lies on that path and no cycle is
added. The arbitration takes the slot's operands straight into its issue
stage, so that boundary is registered on the arbitration's side. The
arbitration gained 2,924 cells, mostly the third place of each write queue.

Pipelining
~~~~~~~~~~

At the slow corner a carry chain of about 40 bits fills a cycle, so the
exact path keeps its carry chains at half that:

* Each MAC multiplier forms 9 x 9 partial products and reduces them with full
  adders to a sum and a carry vector. The lane products stay in that form
  through a second full-adder tree over the eight lanes, and the only carry
  chain is the accumulator's. It subtracts in two 44-bit halves, the high
  half a cycle after the low one, each by two levels of full adders and a
  carry-select add. A dot product leaves the MAC 6 cycles after its last
  chunk issues.
* The multipliers of the pivot unit and of the L scaling reduce their partial
  products the same way and end in one two-operand add. It is split over two
  cycles, except in the Newton step of the pivot reciprocal, whose products
  are at most 60 bits wide and on the critical loop of the factorization.
* The range checks of the roundings are bit reductions rather than compares,
  and the round-up increments select their upper half by the carry of the
  lower one. The pivot update clamps in a cycle of its own, the L rounding
  takes two cycles, and 1/d_j enters the accumulator as a shifted mantissa
  with the product fraction, so it needs no rounding add.

The registered boundaries add latency on the loops of the factorization and
of the back substitution: a cycle from a slot's issue to the MAC, a cycle
from the writeback into the slot, and a cycle on the response of the pivot
reciprocal. Each column of the factorization waits on the pivot loop, which
is the reciprocal port's latency, that cycle and 19 cycles in the pivot
unit, 35 cycles in all at the unit test's latency of 15. Each column of the
inverse waits on two dot products in turn (the diagonal of the column
before, then row j+1 of the column), 10 cycles each from its issue to the
issue that reads its result. The slot leaves the drain of a column in the
cycle that the column's last result is written, because the diagonal
issued a cycle later already reads it from the store.

The unit test measures the rate and the latency (``make unit-chol-large``
and ``make unit-chol-small``). ``test_steady_rate`` runs one subband per
context back to back and takes the rate over whole periods of each slot.
``test_two_in_flight`` takes it over the span from the first to the last of
eight dones, which holds three periods of each slot and the offset between
the slots over seven intervals, so it reads low unless the slots finish
half a period apart. ``test_conditioned`` runs one subband at a time.

=================================== ============ ============ =================
Figure                              Large        Small        Target
=================================== ============ ============ =================
cycles per subband, steady state    555.7        239.2        560 (plan, large)
cycles per subband, two in flight   513.4        206.6        560 (plan, large)
cycles from start to done, alone    1,016-1,035  456-471      3,000
cycles from start to done, steady   1,042-1,277  467-487      3,000
=================================== ============ ============ =================

In steady state each slot takes about 1,110 cycles a subband against about
1,040 alone, and nearly all of the difference is its inverse waiting on the
other slot's factorization (about 490 cycles against 420). Two slots meet
the plan's rate only where contention adds less than about 80 cycles to a
subband, so the margin in steady state is small.

At the top level, carriers 1 to 3 of the large isolation run
(``make top-test_isolation-large``, shares 40/20/20/20, 69-subband jobs)
commit at most 190,871, 195,173 and 198,589 cycles after their
descriptors, against 208,139 for the worst of them on the tree before.

On the tree before the drain, the reciprocal path, the order on the MAC and
the write stream, ``test_two_in_flight`` read 553.0 (large) and 218.6
(small) and ``test_conditioned`` 1,060-1,076 and 480-494 cycles. The
steady-state test, run on that tree, gives 602.9 and 249.0. Before the
boundaries were registered, ``test_two_in_flight`` read 522.9 in the large
build.

Range of X
~~~~~~~~~~

X is held in units where the largest 1/d_j has its top bit at 2^23, and an
entry is clipped at 2^47 - 1, so an entry fits when it is below 2^23 times
the largest 1/d_j. Every entry of X = a^-1 is bounded by the largest diagonal
entry, which is at most 1/lambda for the smallest eigenvalue lambda of a.
The largest 1/d_j is at least 1/d_0 = 1/a_00, which is at least
1/lambda_max. The ratio of the largest entry to the largest 1/d_j is therefore
at most lambda_max / lambda, the condition number of a, and every subband
with a condition number below 2^23 (about 8 * 10^6) fits. The specification
states the rule with 2^22 on the float64 ratio, to leave room for rounding.

Above that no width is enough. An inverse can grow without bound while every
pivot passes the singular rule, as for a bidiagonal L with entries of 128,
whose inverse in the unit test exceeds its largest 1/d_j by 2^196. The
writeback therefore flags every entry of U or X that it clips, and the slot
reports such a subband singular and writes nothing. U itself cannot clip,
because ``|U_ij| <= sqrt(a_ii d_j) < 1``, and neither can L, because
``|L_ij| <= sqrt(a_ii / d_j) < 2^9`` for a pivot that passed the singular rule.

Accuracy
~~~~~~~~

The unit test (``make unit-chol-<build>``) probes the pivots and L in each
slot and checks them, the rebuilt L D L^H and the written X against an
unpivoted float64 LDL^H of A' and the float64 inverse, within the figures of
the specification. The float64 factorization is checked against
``scipy.linalg.ldl`` wherever SciPy does not pivot. For condition numbers up
to 100 the large build measured at most 2^-22.9 for L D L^H - a against the
figure of 2^-18, 2^-19.9 relative for the pivots, 2^-19.5 for L and 2^-16.6 of
the largest entry for X.

Dominance check
---------------

Dom takes the K rows of A' with the shifts t_i and forms every row sum of
the dominance test in exact integers. A row passes through a register for
its shifts, one for the smallest shift and one for the distances t_j - t_min
and the magnitudes ``|Re| + |Im|``. The shifted magnitudes are summed by a tree
that keeps a low part of 24 bits and a high part, each with its own carries,
and joins them in one last stage, so no add spans the 47-bit row sum. Beside
the tree, the products T x A'_ii are formed from 3-bit slices of A'_ii in four
stages (each threshold reads its own copy of A'_ii) and then shifted by
t_i - t_min, so the compares of a row are made in the same cycle as its sum
arrives.

The row evaluation up to the compares is ``bzf_dom_eval``. ``bzf_dom`` keeps
the per-row results, the path choice, the reciprocal requests, the ratio
pipeline and the forwarding of the rows, and both take their sizes, types
and adder functions from ``bzf_dom_pkg``.

The reported r uses the reciprocal of each A'_ii. The row sum is cut to a
20-bit window whose top nibble holds its leading one, which keeps at least
17 significant bits, and the window is multiplied by the 18-bit reciprocal
mantissa from 3-bit slices in four stages. The cut adds at most 2^-16 of r
relative, well inside the specified tolerance. The path choice depends only
on the exact compares, never on r.

Product
-------

Prod issues conj(H) X on the array in lane mode, one (column, segment) lane
result every K issue cycles, and holds six column banks. A bank is taken from
the capture of its column through its power, its reciprocal square root and
its scale to the end of its drain into W beats, which spans more than four
column times, and the capture stalls the array when no bank is free. When
the bank count was chosen, ``make top-test_throughput-large`` gave 616
cycles per subband with four banks and 574 with six, on an earlier tree.
Every step that drops bits rounds to nearest, ties away from zero. In
order:

#. Capture. A lane sum is held as floor(2 x 2^-e) with a flag for the bits
   below, where e is the segment exponent, the bit length of the largest
   magnitude in the segment less 18 (at least 0). Readers round from these
   two fields, so the rounded sums v lie in [-2^18, 2^18].
#. Column power. The squares of v are exact. With more than one segment (the
   small build) the segment powers are aligned to the column's largest
   exponent with rounding. The sum is cut to an 18-bit mantissa, renormalized
   when rounding carries out, and this is the reciprocal square root request
   of the column.
#. sqrt(P) = P x 1/sqrt(P) from the target's reciprocal, cut to 18 bits the
   same way.
#. The column scale rnd(1/sqrt(power) x sqrt(P) x 2^-18), renormalized when
   it rounds up to 2^18.
#. The output rnd(v x scale x 2^(e + 15 - e_out + exponents)), saturated to
   ±32767. The drain shifts the product to floor(2 x) with a sticky bit, by
   a multiple of eight and then by the rest, and rounds from those, so no
   stage adds more than the output width.

Six banks sit behind a three-bit index, so every bank read selects from a
packed view padded to eight slots, in which slots 6 and 7 repeat banks 4 and
5. The segment exponent and the H row segment are selected the same way,
because the large build has one segment behind a one-bit index. The banks are
read and written only at constant places, and entry m of a bank is written
from lane m mod L of segment m / L. No read leaves its array in any cycle,
and an assertion checks every such index wherever its value is used. The
FIFO wrapper reads through a table padded the same way when its depth is not
a power of two (the three-entry H row FIFO ahead of the product's issue).
The held-sum format and the rounding and bit-length functions live in
``bzf_prod_pkg``.

The unit test (``make unit-prod-<build>``) compares every mantissa and every
power request with a model of these steps, and its tie test places lane
sums and outputs exactly on ties and one step off them.

Every multiply of the unit is formed from six slices of the multiplier
(``bzf_prod_mul``). The squares take four stages. The scale path and the
drain register the selected rows of each slice first and take five, because
their multiplier bits each drive a whole slice row in every copy. The power
sums keep low and high parts apart until the column ends, as the dominance
tree does. A capture registers the OR of a lane result's magnitudes, then
the segment exponent with its shift and mask, and writes the bank in its
third cycle. In the small build (``PROD_LANE_COPY``) the sums are copied in
the first cycle, so the array's holding register is free for the next
segment at once. The lane ready is then registered. It is low in the two
cycles after a take, and it is raised only where the column count after
this cycle's bank write leaves a bank free against the drain. The large
build's passes are long enough for the array to hold its result through
all three cycles, and the copy, 7,168 registers on one enable, left the
large bzf_prod short of routing room, so the large build keeps the held
capture. A fourth capture cycle cost the small build 15 cycles per subband
in ``make top-test_throughput-small``, so the shift and mask are decoded
from the bit length in the same cycle as the exponent.

Writer
------

Wr buffers two subbands of W (``bzf_wr_buf``) and then issues, for each item,
the weight bursts, the exponent byte and the status record (``bzf_wr_issue``).
No write crosses a 4 KiB page and the banks are page aligned, so addresses
are formed as a page and an offset, and the window check compares pages
only. The job's bank, status base and window pages are selected into
registers, the three base addresses of an item and the window intersection
follow a cycle later, then the step address, then the page check. Page sums
are split into two halves, and the carry between them is registered with
the selection, so no path ripples through a whole page number. A step
issues at the earliest four cycles after its item changes and two cycles
after its step changes, and a window commit holds the checks of its carrier
for three cycles. In simulation an assertion compares every page check with
the byte range check of the interface. The W side (``bzf_wr_wchan``) replays
the accepted bursts in order from the buffer or from the descriptor's
payload, and the response side (``bzf_wr_track``) counts writes in flight per carrier for
``idle_o`` and ``quiet_o``. Intake keeps every status range and write bank
off the banks that the apply datapath holds or will hold while the job
writes (interface, Validation), so any write that touches the held bank,
weights, exponents and records alike, is a design fault. An assertion
checks each write burst against the held bank as the issuing job's own
bank bases and NUM_SUB give it.

Admission accounting
--------------------

Each carrier has a level for the array and another for the exact path. A
level is an unsigned deficit measured from the carrier served least so far.
The carriers that are kept (backlogged with a nonzero share) all have a
level, the lowest of them is exactly zero, and every other carrier holds
zero. On every array issue cycle each kept carrier gains its share.
Admission to the Gram stage charges the admitted carrier COST_TERMS4 times
the sum of the shares kept in the cycle of the charge, and the context
stores that sum. The path
decision refunds the passes that the subband will not issue (the series
steps it does not need, or all three on the exact path) at the stored sum,
and a product pass that is charged and will never issue is returned the
same way as soon as that is known: when chol reports the subband singular,
or when the job is aborted (deadline, window, bus or disable) before prod
takes the subband. A subband withdrawn from the gram wait returns its whole
charge. Its three series steps and then its Gram pass go through the refund
port, each in a cycle without a path decision, and its product pass is
returned as an owed pass. No subband is admitted to gram until both refunds
are made, because they read the context from the gram register. The pick
is the candidate with the largest level. The exact path uses the same rule
with its own shares, a unit cost per chol admission and no returns.

Every context keeps an owed bit from its admission until prod takes it or
its pass is returned. A subband withdrawn from the prod wait was counted as
issued when it was loaded, so its bit is set again and the pass is
returned, unless chol found the subband singular and the pass was returned
then. A context whose pass is due raises a pending bit, and
the pending bits are served one a cycle, lowest context first, through the
admission's skip port, so several returns known in one cycle are each made
exactly once within NUM_CTX cycles. A context is not filled again while it
owes a pass, because the return reads the share sum and epoch that the
context kept at admission.

One update
~~~~~~~~~~

Every event that moves a level lands in one update of the level register:
the gain, the charge, the refund, the return of a skipped pass, the floor,
a join and a leave. The update runs every second cycle and folds the
events of two input cycles into one. Each event of an input cycle is
registered once, the steps of two consecutive input cycles are summed with
the kept set of the later one, and the update applies them all together:

* A carrier that is kept in the update and was kept before it continues.
  Its new level is its level plus its step (gain plus returns less charge)
  less the lowest such sum over every continuing carrier, so the lowest
  continuing carrier lands on zero. The floor is taken over exactly the
  carriers that continue in the update that applies it.
* A carrier whose backlog ends while its sum is below the sum of every
  continuing backlogged carrier is held. It stays in the update and in the
  floor, is not offered to the pick, gains its share and takes its
  returns. It leaves in the first update in which its sum is no longer
  below every continuing backlogged carrier's, or at once when its share
  is written to zero or no backlogged carrier continues.
* A carrier that leaves the kept set (its backlog ends and it is not held,
  its hold ends, or its share is written to zero) is cleared in the same
  update, and the terms that land with it are dropped.
* A carrier that joins enters at zero, the level of the lowest kept
  carrier, in the same update, and the terms that land with it are
  dropped. A joiner therefore never starts ahead of a carrier that stayed.
  Together with the hold, a carrier that leaves and rejoins the backlog
  forfeits its credit but keeps its debt, so it can only lose by it.
* A level that would pass CAP is held at CAP. CAP is the stated bound
  rounded up to a power of two less one. While the shares are held the
  levels are meant to stay within the bound, so that the hold never acts.
  Simulation asserts this, and its proof is undecided (formal notes).

A share write restarts nothing. It clears no level and drops no return.
Gains use the new shares from the cycle after the write, and each charge
and its returns keep the share sum stored at admission. A carrier whose
share is written to zero leaves the kept set like any other leaver.

To fit 2.5 ns with levels of up to 29 bits, the update never adds, searches
and subtracts in one cycle. It takes two cycles, with a register in the
middle of the level loop, and a phase bit alternates a select cycle with
an apply cycle. The first cycle after reset is a select cycle.

* Stage 1 registers the terms of every input cycle: kept and weighted
  sets, gains, the charge with its cost, and the returns that pass the
  epoch compare.
* Stage 2 holds the terms that it sees in a select cycle. In the apply
  cycle it loads each carrier's step and the step difference of every
  ordered pair from the held terms plus the terms it sees then. A carrier
  counts as backlogged in the update only when it was backlogged in both
  input cycles, and its share as nonzero only when it was nonzero in both.
  A carrier that misses either cycle is therefore treated as leaving (held
  or cleared), and if it is backlogged again it joins in the next update.
  The returns of a carrier that the last select cleared are dropped from
  both input cycles, because their epoch compare came before the clear.
  To keep the apply short, stage 1 also registers the gain and charge
  differences of every pair c < k, the held cycle keeps them summed
  (``fold_net_diff_q``), and the returns of both input cycles are summed
  for each carrier as they arrive (``return_sum_q``). Each step
  difference is then a sum of four wide terms and the gain difference,
  and (k, c) takes the negation of the pair terms of (c, k).
* In the select cycle every ordered pair's level difference plus step
  difference is one add of two registers, all pairs in parallel. The
  signs of those pair sums pick the lowest continuing carrier (ties to the
  lower index), the held carriers and the clears. The pair sums, the
  over-CAP bits, a one-hot select for each carrier of the pair sum it
  lands on and the new kept set are registered. The clear bits and the
  epochs of cleared carriers take effect at the end of the select cycle.
* In the apply cycle each new level is its selected pair sum, CAP, or
  zero, and each level difference of a pair c < k is the difference of
  the two new levels. Levels, differences and the kept set load together,
  so the differences always match the levels (``a_level_pairs``) and a
  carrier outside the kept set always holds zero (``a_level_rest``).

The pair (k, c) subtracts the stored difference of (c, k), so only half of
the differences are stored. The hold at CAP is a reduction of the bits
above CAP, made in the select cycle.

A charge is in the levels four or five cycles after its input cycle,
depending on the phase. The pick register therefore takes no pick in the
cycle of a charge or in the four cycles after it, so the offered picks of
one resource are at least six cycles apart. A subband costs hundreds of
issue cycles, so this costs no throughput. A gain likewise reaches the
offered pick five or six cycles after its input cycle.

A carrier with a nonzero share is offered to the pick only when it has
been backlogged with a nonzero share in each of its last six input
cycles, the current one included. Its join or leave is then in the levels
before its charge lands, so a charge never lands on a joiner and no pick
reads a level that a clear has not yet reached. Without this, a carrier
that joins in the first input cycle of a fold and is charged in the
second has its charge dropped with the joiner's terms, and a carrier that
misses one cycle is picked on the credit that the clear is about to take
(design review, Review of the two-cycle admission update). A joiner waits
at most five cycles for it. While any carrier with a nonzero share is
backlogged, a carrier with share 0 is not offered, as before, even in the
cycles in which no carrier with a share has yet been backlogged for six.
``a_charge_not_joining`` checks that no charge of a carrier offered under
this rule reaches an update in which that carrier joins. A carrier picked
with share 0 whose share is written in the cycle of its charge still joins
with that charge dropped, as the charges of share 0 are.

With the scheduler synthesized alone at the slow corner
(``make run-synth TOP=bzf_sched BUILD=<build>``), both timing figures meet
400 MHz. The netlist timing with ideal clocks has 16 ps to spare in the
large build and 179 ps in the small one, and the estimate of the layout
has 15 ps and 34 ps. The one-cycle update missed by 130 ps and 123 ps. In
the large build the worst netlist path is now a charge bit of stage 1 (the
share sum, the cost product and the pair registers), with 63 ps on the next
one, and in the small build it lies outside the admission. Synthesis
builds the adds as ripple chains as far as its estimate of the layout
allows and trades the rest of the time for area, so both figures move by
tens of picoseconds with small changes of the text.

Without the hold, a carrier that left right after its own charge landed
would have the charge forgiven and rejoin level with the carrier served
least, and at 40/20/20/20 such a carrier took nearly every admission
(design review, Review of the admission rebuild, case 1). The hold decision
uses the signs of the pair sums that the update forms anyway.

A cleared level has already forgiven every charge of its carrier, so the
refunds and returns of those charges are dropped. Each carrier's epoch
(``epoch_o``) advances at the edge of the select that clears it. The
register behind it (``epoch_q``) advances one cycle later, and the epoch is
``epoch_q`` plus ``stale_q``, which keeps the epoch out of the select's
logic. A return is compared with the epoch in stage 1. Stage 2 drops one
whose carrier the last select cleared, which is the same test as a second
epoch compare. The clear bits are registered twice at the select's edge, as
``cleared_q``, which holds until the next select, and as ``stale_q``, which
is set only in the apply cycle. The step adds see the drop as a register
bit, and neither the epoch compare nor the select logic lies in front of
them. ``a_clears_epoched`` ties the clear bits to the epochs, and
``a_drop_copied`` ties ``stale_q`` to ``cleared_q``. A return that reaches
the update with the clear or after it finds its carrier not continuing and
is dropped there. Every context also keeps a
current bit from its charge, and the first clear of its carrier after the
charge drops it. A return is credited only when the bit is set and the
epoch kept at the charge still matches. The bit alone decides for any
number of clears, and the four-bit epoch covers the cycles between the read
of the bit and the compare.

No pick is made on a level that lacks a charge. Returns and gains still on
their way are not seen by a pick, which the invariants of the formal notes
allow for.

Pick and tie order
~~~~~~~~~~~~~~~~~~

The pick is the backlogged carrier with the largest level, from pairwise
compares of the registered levels, and a carrier with share 0 is picked
only when no carrier with a nonzero share is backlogged. Its charge then
lands on a carrier that is not kept and is dropped. Equal levels go to the
smaller share, and between equal shares to the carrier admitted least
recently.
The order of admissions is kept as an age matrix of NUM_CAR^2 flops, in
which each charge makes its carrier the youngest and reset makes the lowest
index the oldest. Gains lag the charges by the work in flight, so the tie
order matters more than usual. With round robin ties, four carriers at
40/20/20/20 that join together are admitted in turn until the gains of
carrier 0 count, and on the exact path the levels come back to all equal
every five admissions, where round robin could give the tie to a carrier
admitted after the one that had waited longest. Either left a carrier below
its share less one subband in the first windows. The unit-admit tests
``test_join_four_array`` and ``test_join_four_exact`` check every window of
four carriers that join together at 40/20/20/20.

Bounds and the share window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each level lies in [0, CAP] by the update itself, whatever the shares do.
While the shares are held each level stays within
B = NUM_CAR^2 x (NUM_CTX + 2) x COST x 255, and CAP is the next power of two
less one, so the hold does not act. The first is proved for two and three
carriers, and the second is asserted in every simulation of the unit. The
share window is a per-carrier
rule. A carrier with a nonzero share that stays backlogged over 32
admissions, with the shares held, receives at least its share over the sum
of all nonzero shares of the array cycles issued in that window, less one
subband's cycles and the product passes it still owes (below). Every other
carrier's backlog, aborts, disables and returns are free, as in the
isolation run, where carrier 0 leaves and rejoins the backlog every few
admissions. The formal notes give the
invariants behind the bound and the window and the jobs meant to prove
them, of which the bound with held shares and the window are undecided.
The window with one subband's allowance does not hold for every share
setting (design review, Review of the admission rebuild, case 3).

The full four-term cost is charged at admission, because charging the
product pass later would let a carrier whose subbands sit in chol hold
array cycles that the others are owed. A carrier whose own product passes
come back late, as singular subbands do after chol, can then get less than
its share less one subband over 32 admissions, by up to the CTX_PER_CAR
product passes of its own contexts. The same holds for its exact subbands,
whose product passes issue only after chol. The allowance therefore covers
the carrier's own product passes that are charged and not yet issued or
returned at the window's last admission, and only those. The unit-admit tests
``test_window_late_skips`` (for the carrier whose subbands go singular) and
``test_window_late_skips_other_carriers`` (every window of the other
carrier) cover both sides.
