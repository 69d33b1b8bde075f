Bergenia-ZF interface specification
===================================

Bergenia-ZF computes downlink zero-forcing precoding weights
W = H^H (H H^H + sigma^2 I)^-1 for every subband of up to four carriers.
Software describes a job (one refresh of every subband of one carrier) in a
descriptor ring, the engine reads the channel estimates H over its AXI4
manager, writes W into the carrier's inactive weight bank together with one
status record per subband, and flips the carrier's bank select at the next
slot strobe.
Everything that is seen at the ports and registers is given here.
The engine's internals are described in the architecture notes.

Builds
------

Both builds share every RTL file and differ only in the configuration
package that the file list picks.

========================== ================= =================
Parameter                   large             small
========================== ================= =================
antennas M                  64                32
layers K                    16                8
carriers C                  4                 2
array lanes L               64                16
manager data width DW       256               128
bytes per beat B            32                16
H or W bytes per subband    4096 (128 beats)  1024 (64 beats)
subbands per job            1 to 69           1 to 69
========================== ================= =================

Ports
-----

All ports are synchronous to ``clk_i`` (400 MHz in the reference flow).

================== ======= ========= ===========================================
Signal             Dir     Width     Meaning
================== ======= ========= ===========================================
clk_i              in      1         clock
rst_ni             in      1         reset, active low, asserted asynchronously
s_axil_*           sub     see below AXI4-Lite subordinate, 16-bit address, 32-bit data
m_axi_*            mgr     see below AXI4 manager, 40-bit address, DW-bit data
slot_strobe_i      in      1         one-cycle pulse at every NR slot boundary
slot_num_i         in      16        slot number, valid with the strobe
bank_sel_o         out     C         weight bank used by the apply datapath, per carrier
irq_o              out     1         level interrupt
================== ======= ========= ===========================================

The AXI4-Lite subordinate has the signals ``awvalid awready awaddr[15:0]
awprot[2:0] wvalid wready wdata[31:0] wstrb[3:0] bvalid bready bresp[1:0]
arvalid arready araddr[15:0] arprot[2:0] rvalid rready rdata[31:0]
rresp[1:0]``, each with the prefix ``s_axil_`` and the suffix ``_i`` or
``_o`` for its direction.
The AXI4 manager has ``awvalid awready awid[3:0] awaddr[39:0] awlen[7:0]
awsize[2:0] awburst[1:0] awlock awcache[3:0] awprot[2:0] wvalid wready
wdata wstrb wlast bvalid bready bid[3:0] bresp[1:0] arvalid arready
arid[3:0] araddr[39:0] arlen[7:0] arsize[2:0] arburst[1:0] arlock
arcache[3:0] arprot[2:0] rvalid rready rid[3:0] rdata rresp[1:0] rlast``,
each with the prefix ``m_axi_``.

Manager transfers follow these rules:

* Every burst is INCR with AWSIZE and ARSIZE equal to the full beat, IDs
  are zero, AxLOCK is 0, AxCACHE is 0011 and AxPROT is 000.
* Reads are at most 16 beats long and never cross a 4 KiB boundary.
  At most 16 read bursts are outstanding.
  RREADY is high from the second cycle after ``rst_ni`` rises, so the
  engine never stalls the read data channel.
* Writes are at most 16 beats long and never cross a 4 KiB boundary.
  Write data for a burst is never offered before its AW handshake.
* Responses are expected in order on each channel (one ID).
  A response other than OKAY is an error of the job that issued the burst.

Reset
-----

The engine has one clock and one reset, so a reset always covers the whole
engine.
While ``rst_ni`` is low every valid and ready output is low, ``bank_sel_o``
is zero and ``irq_o`` is low.
Reset returns every register to the value in the register tables, empties
every ring (head and tail zero), clears every job, result and sticky bit,
and sets TIME to zero.
The memory system behind the manager is reset together with the engine, so
no response to a burst issued before reset arrives afterwards.

In the first cycle after ``rst_ni`` rises the AXI4-Lite subordinate may
already raise its ready signals, and an access in that cycle is served
normally.
TIME counts from zero in that first cycle.

Data formats
------------

A complex entry is 32 bits in memory: the real part in bits 15:0 and the
imaginary part in bits 31:16, each a 16-bit two's-complement mantissa.
Byte order is little-endian.

Channel estimates
~~~~~~~~~~~~~~~~~

Subband s of a job holds K rows (layers) of M entries (antennas), row-major,
so entry (k, m) is at byte ``H_BASE + s * HBYTES + (k * M + m) * 4`` with
HBYTES = 4 * M * K.
Each subband has a signed 8-bit exponent e, byte s of the job's exponent
table at ``EXP_BASE + s``.
The entry value is mantissa * 2^(e - 15).

Weights
~~~~~~~

A weight bank starts with an exponent block of 128 bytes, byte s holding
the signed output exponent of subband s.
The weights of subband s start at ``BANK_BASE + 4096 + s * HBYTES``.
They are stored layer-major, one run of M entries per layer, so entry
(m, k) of W, for antenna m and layer k, is at
``BANK_BASE + 4096 + s * HBYTES + (k * M + m) * 4``.
A layer is one contiguous run of 4 * M bytes.
The value of a weight entry is mantissa * 2^(e_out - 15).
The engine writes exponent byte s only for s below NUM_SUB and never writes
bytes 128 to 4095 of a bank.

Status records
~~~~~~~~~~~~~~

Each subband of a job gets one 16-byte record at ``STAT_BASE + 16 * s``.

====== ======== ====================================================
Word   Bits     Field
====== ======== ====================================================
0      1:0      result: 1 weights, 2 singular, 3 stale
0      2        path: 0 series, 1 exact
0      5:3      term count N (2, 3 or 4), 0 on the exact path
0      10:8     stale cause: 0 none, 1 deadline, 2 window, 3 bus, 4 disable
0      31:16    r in UQ4.12, saturated at 0xFFFF
1      7:0      output exponent e_out (signed)
1      14:8     subband index s
1      31:16    descriptor tag bits 15:0
0, 1   other    zero
2, 3   all      zero
====== ======== ====================================================

A stale record carries the path, term count and r only when the path
decision came before the cycle in which the abort takes part (Abort), and
zero otherwise. Its e_out is zero when it carries no path decision, and zero
or the job's e_out when it does.

Numeric rules
-------------

All rounding is to nearest with ties away from zero, written ``rnd()``
below.
The path choice depends on these rules bit for bit, so the reference model
follows them exactly.

Gram matrix
~~~~~~~~~~~

With H in integer mantissas, the engine forms the exact Gram matrix
G_ij = sum_m H_im conj(H_jm) in wide integers (no rounding).
sigma^2 is the carrier's SIGMA2 register, mant * 2^sexp in real units.
It is aligned to the Gram's integer scale 2^(2e - 30) as
``sig = rnd(mant * 2^(sexp + 30 - 2e))``, saturated to 2^47 - 1, and added
to every diagonal entry: A = G + sig I.

Equilibration
~~~~~~~~~~~~~

For every index i let b_i be the bit length of A_ii (0 when A_ii is 0) and
u_i = ceil((b_i - 17) / 2).
With u_max the largest u_i, the shift of index i is
t_i = max(u_i, u_max - 15).
The normalized matrix is A'_ij = rnd(A_ij * 2^-(t_i + t_j)), with the real
and imaginary parts rounded separately and each saturated to
±(2^17 - 1).
An unclamped nonzero diagonal entry therefore lies in [2^15, 2^17 - 1].

The inverse of A follows from that of A' as A^-1 = S A'^-1 S with
S = diag(2^-t_i), and the truncated series on A' equals the truncated series
on A term by term, so the error bound below holds for the unscaled matrix.

Dominance ratio and path choice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

D is the diagonal of A' and E the rest.
With t_min the smallest t_i, each row gets

* rowsum_i = sum over j != i of ``(|Re A'_ij| + |Im A'_ij|) * 2^(t_j - t_min)``
* diag_i = A'_ii * 2^(t_i - t_min)

so rowsum_i / diag_i is the unscaled ratio of row i.
The thresholds T1, T2 and T3 are UQ1.16 numbers (17-bit registers).
For a threshold T, "r >= T" holds when some row has
``rowsum_i * 2^16 >= T * diag_i``, and "r >= 1" when some row has
``rowsum_i >= diag_i``.
A row with diag_i <= 0 satisfies both for every T.

=================================== ==============================
Condition (first that holds)        Work
=================================== ==============================
r >= 1                              exact path
r < T1                              series, N = 2
r < T2                              series, N = 3
r < T3                              series, N = 4
otherwise                           exact path
=================================== ==============================

A ratio exactly at a threshold therefore takes the costlier choice.
Software is expected to program T1 <= T2 <= T3.
When it does not, the table is still applied top to bottom as written.

The reported r is the largest rowsum_i / diag_i in UQ4.12, saturated at
0xFFFF. When a row has diag_i <= 0 the reported r is 0xFFFF.
It is computed with the engine's reciprocal and lies within 2 LSB plus
2^-11 x r of the exact largest ratio of A'.
It is a report only and has no effect on the path.

Series path
~~~~~~~~~~~

The series path evaluates X_N = sum over n = 0..N of (-D^-1 E)^n D^-1 on
A' in block floating point with 18-bit mantissas and wide accumulators.
It takes the Horner steps X_j = D^-1 (I - E X_(j-1)) from X_0 = D^-1, with
D^-1 the 18-bit reciprocals of the reciprocal unit. Each column of each X_j
has a block exponent of its own, and each part of it is the nearest mantissa
within ±(2^17 - 1) to the step formed from the held X_(j-1). The exponent puts
the largest part of the column at 2^16 or more. A column whose largest part
would lie within 2^-11 below 2^17 may take the next exponent up instead, and
its largest part is then at least 2^16 - 2^5.
Its truncation error is at most r^(N+1) / (1 - r) of the infinity norm of
A^-1.
On at least 99% of subbands the rounding of the datapath adds at most
2^-11 in relative infinity norm. This is the accuracy target, and
Verification figures gives how it is measured.

Exact path
~~~~~~~~~~

The exact path computes A'^-1 by an LDL^H factorization A' = L D L^H and a
triangular inverse.
The rules below are stated on a = A' * 2^-17, whose unclamped diagonal lies
in [2^-2, 1), with p_j the float64 pivots of a, lambda the smallest
eigenvalue of a and K the layer count.

A subband is marked singular in three cases:

* A pivot p_k is not greater than a_kk * 2^-16.
  Subbands whose float64 pivot ratio p_k / a_kk lies between 2^-17 and
  2^-15 may be marked either way.
* The inverse does not fit the 48-bit format of X.
  With rho the largest real or imaginary part of an entry of a^-1 times the
  smallest p_j, a subband with rho below 2^22 is never marked for this
  reason, and one with rho of 2^25 or more always is.
  Between the two it may be marked either way.
  Because rho never exceeds the condition number of a, this needs a
  condition number above 4 * 10^6.
* The reciprocal unit answers a pivot with an error.
  The unit does so only for a request that is not positive or whose
  reciprocal falls below its smallest exponent.
  The exact path asks only for pivots that passed the first rule, as a
  mantissa in [2^17, 2^18) with an exponent in [-47, -17], so this case is
  not reached in operation and exists to keep a faulty answer out of the
  weights.

A singular subband gets zero weights (every mantissa 0, exponent e_out) and
result 2, and its job still commits.

The factors and the inverse of a regular subband are within the following
figures of their float64 values, with e = K * 2^-22.

=============================== ===================================================
Quantity                        Bound on the error
=============================== ===================================================
each entry of L D L^H - a       e
pivot d_j                       2 K e d_j / lambda
L_ij                            2 K e (1 + sqrt(a_ii / lambda)) / lambda + 2^-23
each entry of X = a^-1 [#]_     2 K e / lambda^2 + ``(K 2^-22 + 2^-17) max |X|``
=============================== ===================================================

The first figure follows from the formats.
An entry of L D L^H is a sum of at most K terms L_ik d_k conj(L_jk).
L is held in Q10.22, so each L_ik carries at most 2^-23, and its factor
``|d_k L_jk|`` is at most 1 because ``|L_jk|^2 d_k <= a_jj < 1``.
U = L D and the pivots are held in Q1.30 and the refined reciprocals to 33
bits, which adds less than 2^-23 per term, and a factor of two covers both.
The 2-norm of that difference E is then at most K e.
The pivot and L figures are the first-order perturbation bounds of
d_j = 1 / (a_1:j^-1)_jj and of L_ij = a_i,1:j a_1:j^-1 e_j under that
difference, and the X figure is the bound ``||X E X|| <= ||E|| / lambda^2``.
Each carries a factor of two for the higher-order terms.
The X figure adds the rounding of X to its own fixed point, at most
K 2^-22 of its largest entry after the back substitution, and the rounding
to 18-bit mantissas under one block exponent, at most 2^-17 of the largest
entry.

.. [#] X as written, times the power of two of its block exponent.

Normalization and output
~~~~~~~~~~~~~~~~~~~~~~~~

Each layer column k of W = H^H A^-1 is scaled so that its power
``sum_m |W_mk|^2`` equals the carrier's target P = mant * 2^texp (TARGET
register).
Because no entry of a normalized column exceeds sqrt(P) in magnitude, the
output exponent is fixed by the target as the smallest integer e_out with
P <= 2^(2 e_out), clamped to [-128, 127].
Mantissas are rnd(value * 2^(15 - e_out)) saturated to ±32767.
A TARGET mantissa of zero gives e_out -128 and all-zero weights.
A column whose power is zero is written as zeros.
Every subband of a job has the same e_out.

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses.
The register header for software, ``sw/bzf_regs.h``, gives these offsets
and fields under the names used here, with the prefix ``BZF_``.
Access types: RO read only, RW read and write, W1C write one to clear, WO
write only (reads as zero), and RWE (an entry of the ring, writable only
while software owns it).

Reads of an address that is not in the map return zero with SLVERR.
Writes to such an address are ignored with SLVERR.
A write to an RO register is ignored with OKAY.
A write applies only to the bytes whose WSTRB bit is set.
A command (WIN_COMMIT, RING_TAIL) acts when byte 0 is strobed.
Bits outside a register's fields read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

======= ============ ====== ============ =====================================
Offset  Name         Access Reset        Fields
======= ============ ====== ============ =====================================
0x000   ID           RO     0x425A_0100  identity 0x425A, version 1.0
0x004   BUILD        RO     build        7:0 M, 15:8 K, 19:16 C, 23:20 DW/32, 31:24 L
0x008   TIME         RO     0            free-running cycle counter
0x010   IRQ_STATUS   W1C    0            c commit, 8+c stale, 16+c error
0x014   IRQ_ENABLE   RW     0            same bit layout as IRQ_STATUS
======= ============ ====== ============ =====================================

``irq_o`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set.
An IRQ_STATUS bit is written in the cycle after its event (the strobe for a
commit) and reads as set from the next cycle. It stays set until software
clears it. Only the bits of carriers present in the build exist, and the
others read as zero. The error bit is set when an event sets an
ERROR bit that was clear, or that is being cleared in the same cycle.

A register write takes effect in the cycle after both its AW and W
transfers, or, while the previous write's B waits, in the cycle after that
B transfer. Its B follows in the next cycle. A read samples the register in
the cycle after its AR transfer, or, while the previous read's R waits, in
the cycle after that R transfer.

Per-carrier registers
~~~~~~~~~~~~~~~~~~~~~

Carrier c has a block at 0x200 + 0x200 * c.
The offsets below are within that block.

======= ============ ====== ======= ================================================
Offset  Name         Access Reset   Fields
======= ============ ====== ======= ================================================
0x000   CTRL         RW     0       0 enable
0x004   STATUS       RO     0x22    0 enabled, 1 idle, 2 busy, 3 commit pending,
                                    4 bank, 5 window quiescent, 6 stale
0x008   ERROR        W1C    0       0 rejected descriptor, 1 window, 2 bus,
                                    3 ring, 4 deadline
0x00C   COMMIT       RO     0       15:0 slot of the last flip, 31:16 tag bits 15:0
0x010   WIN_BASE     RW     0       27:0 first 4 KiB page of the shadow window
0x014   WIN_LIMIT    RW     0       27:0 first page past the shadow window
0x018   WIN_COMMIT   WO     -       bit 0 set: shadow window becomes current
0x020   BANK0_LO     RW     0       bank 0 base, bits 31:0
0x024   BANK0_HI     RW     0       7:0 bank 0 base, bits 39:32
0x028   BANK1_LO     RW     0       bank 1 base, bits 31:0
0x02C   BANK1_HI     RW     0       7:0 bank 1 base, bits 39:32
0x030   NUM_SUB      RW     1       6:0 subbands per job
0x034   SHARES       RW     0x0101  7:0 array share, 15:8 exact share
0x038   THRESH1      RW     0       16:0 T1, UQ1.16
0x03C   THRESH2      RW     0       16:0 T2
0x040   THRESH3      RW     0       16:0 T3
0x044   SIGMA2       RW     0       15:0 mantissa (unsigned), 23:16 exponent (signed)
0x048   TARGET       RW     0x1     15:0 mantissa (unsigned), 23:16 exponent (signed)
0x04C   RING_HEAD    RO     0       2:0 head pointer
0x050   RING_TAIL    RW     0       2:0 tail pointer
0x054   WIN_CUR_BASE RO     0       27:0 first page of the current window
0x058   WIN_CUR_LIM  RO     0       27:0 first page past the current window
0x080   RING[e]      RWE    0       e = 0..3 at 0x080 + 0x20 * e, eight words each
0x100   JOB[j]       RO     0       j = 0..1 at 0x100 + 0x40 * j, job slot records
======= ============ ====== ======= ================================================

The words of a ring entry are, at offsets 0x00 to 0x1C: H_BASE_LO,
H_BASE_HI (7:0), EXP_BASE_LO, EXP_BASE_HI (7:0), STAT_BASE_LO,
STAT_BASE_HI (7:0), DEADLINE and TAG.

The words of a job slot record are, at offsets 0x00 to 0x18.
Offsets 0x1C to 0x3C of a record are not in the map.

====== ========= ================================================================
Offset Name      Fields
====== ========= ================================================================
0x00   SUMMARY   1:0 state (0 free, 1 running, 2 committed, 3 stale),
                 4:2 cause (as the record's stale cause), 14:8 first failing
                 subband, 22:16 subbands with a result, 31:24 zero
0x04   TAG       descriptor tag
0x08   RESULT0   two bits per subband s = 0..15 at bits 2s+1:2s
0x0C   RESULT1   subbands 16..31
0x10   RESULT2   subbands 32..47
0x14   RESULT3   subbands 48..63
0x18   RESULT4   subbands 64..68
====== ========= ================================================================

A two-bit result is 0 before the subband has a result, then 1 weights,
2 singular or 3 stale.
SUMMARY's first failing subband is the lowest index whose result is
singular or stale, and reads 0 while no subband has failed, so software
tells the two apart by RESULT. Its cause is the first non-zero cause of a
result, replaced by the cause of a stale job end.
A job slot record is cleared when a new descriptor is taken into that slot
and is otherwise kept, so both live jobs of a carrier have their own
results and the record of a finished job stays readable until its slot is
reused.

STATUS bits:

* enabled: the enable is in force.
* idle: no job slot is in use, every context is empty and every write has
  its response. A change of CTRL.enable takes effect only while idle, except
  that clearing it aborts the running jobs first.
* busy: a job slot is in use.
* commit pending: a job has finished and waits for a slot strobe.
* bank: the carrier's ``bank_sel_o``.
* window quiescent: low in the cycle after a WIN_COMMIT write takes effect
  and stays low until every burst issued before the commit has its
  response.
* stale: the last job to end was stale. Cleared when a job flips.

Descriptor ring
---------------

Each carrier has a ring of four entries with 3-bit head and tail pointers,
so (tail - head) mod 8 is the number of entries that the engine owns
(0 to 4).
An entry e is owned by the engine while it lies in [head, tail) modulo 4.

Software fills the entry at index tail mod 4, then writes RING_TAIL with
the next pointer value.
A tail write is applied when (new - head) mod 8 <= 4 and
(new - head) mod 8 >= (tail - head) mod 8, with head as it stood before
the cycle of the write.
Otherwise it is ignored and sets ERROR.ring.
A write to an entry that the engine owns is ignored and sets ERROR.ring.

The engine takes the entry at head when the carrier is enabled and one of
its two job slots is free, into the lower-numbered free slot. Software finds
a job's record by its TAG.
Taking copies the entry together with the carrier's NUM_SUB, THRESH1 to 3,
SIGMA2, TARGET, current window and both bank bases, so later register
writes affect only later jobs.
A job writes the bank that is inactive while it runs, which is the bank
left inactive by the previous job's flip or stale decision.
The head advances in the cycle after the take, and the entry stays owned
through that cycle, so RING_HEAD shows the new head from the second cycle
after the take.

Validation
~~~~~~~~~~

A descriptor is rejected whole, before any memory access, when any of these
holds:

* NUM_SUB is 0 or above 69.
* H_BASE or either bank base is not 4 KiB aligned, EXP_BASE is not 128-byte
  aligned, or STAT_BASE is not 16-byte aligned.
* One of these ranges is not inside the current window:
  [H_BASE, H_BASE + NUM_SUB * HBYTES), [EXP_BASE, EXP_BASE + 128),
  [STAT_BASE, STAT_BASE + 16 * NUM_SUB) and, for each bank,
  [BANK, BANK + 4096 + NUM_SUB * HBYTES).
* The status range [STAT_BASE, STAT_BASE + 16 * NUM_SUB) overlaps a weight
  range, so that no record can land in a bank that the apply datapath holds
  or will hold before the record is written. The weight ranges are
  [BANK, BANK + 4096 + n * HBYTES) for both banks of the descriptor, with
  its own NUM_SUB as n, for both banks of the carrier's other job while
  that job is in its slot, with that job's bank bases and NUM_SUB, and for
  the bank that the apply datapath holds, with the bank base and NUM_SUB of
  the job whose flip made it active. The last range exists from the
  carrier's first flip after reset on. Ranges that only touch do not
  overlap.
* The bank that the job will write overlaps a bank that the apply datapath
  holds while the job writes. With S the carrier's bank select when the
  descriptor is taken, the job writes its bank 1-S, or its bank S if the
  carrier's other job flips first. The weight ranges checked are those of
  its two banks against each other (which also covers bank 0 before the
  carrier's first flip), of its bank 1-S against the bank that the apply
  datapath holds, and, while the other job is in its slot, of its bank S
  against the other job's bank 1-S.

S and the bank that the apply datapath holds are taken as ``bank_sel_o``
shows them in the cycle in which the descriptor is taken. In the first
cycle in which it shows the other job's flip, S is the new select and the
held bank is the one that the flipped job wrote. The flipped job still
counts as the other job in that cycle, with both its banks.

A rejected descriptor sets ERROR.rejected and IRQ_STATUS error, frees its
job slot and yields no results. It leaves both job slot records as they
were.
The ring moves on to the next entry.

Jobs
----

A job of a carrier runs after the previous job of that carrier has flipped
or been declared stale.
The next descriptor may be taken and its H read while the previous job is
still finishing, but none of its subbands is computed before that flip.
After a stale job, the next job starts only once every subband of the stale
job has left the engine and every write of it has its response.

Every subband of a running job yields exactly one result (weights, singular
or stale), which is kept in the job slot record and written once as a status
record where the window allows.
A job finishes when every subband has a result and every write of the job
has an OKAY response.

Commit
~~~~~~

At the first slot strobe after a job finishes, and only if TIME at that
strobe is before the job's deadline (signed 32-bit difference
DEADLINE - TIME > 0), the engine toggles the carrier's ``bank_sel_o`` on
that clock edge, so it has the new value in the cycle after the strobe.
COMMIT records ``slot_num_i`` and the tag, IRQ_STATUS commit is set and the
job slot record's state becomes committed.

The apply datapath samples ``bank_sel_o`` in the cycle after each strobe and
uses that bank for the whole slot, so the new weights apply from the commit
slot itself.
No write of a carrier's jobs is ever issued to the bank that the carrier's
apply datapath holds. Validation compares a descriptor with the banks of
its own carrier only, so software must keep each carrier's banks out of the
ranges that other carriers write.

In the isolation configuration of the scheduler (shares 40/20/20/20, or
40/20 in the small build, with carrier 0 faulting), carriers 1 to C-1 must
commit a job within 1 ms (400,000 cycles) of its descriptor. The target assumes a slot of 0.5 ms (200,000 cycles), the
slot of a 273-PRB carrier with 30 kHz subcarriers, and a descriptor handed
over when the carrier's previous job has ended. A job that finishes just
after a strobe waits nearly a whole slot for its flip, so a job that
finishes within 1 ms less one slot (200,000 cycles) of its descriptor
commits within 1 ms at any slot phase.

Deadline
~~~~~~~~

A job that has not flipped when TIME - DEADLINE >= 0 (signed) is stale.
If it is still running it is aborted, and if it has finished its flip is
cancelled.
The bank keeps its value and ERROR.deadline is set.
When the stale job has ended (every subband has its record and every write
its response), STATUS.stale and IRQ_STATUS stale are set and the job slot
record's state becomes stale.
The same happens at the end of a job aborted for any other cause.
The deadline is checked from the cycle after the descriptor passes
validation, and not while it waits in the ring.
Each carrier's deadline is checked on its own, so several jobs expiring in
one cycle are independent events.

Abort
~~~~~

An aborted job (deadline, window, bus or disable) computes no further
subbands, apart from those taken from a wait as below, and writes no more
weights. It places no weight, exponent byte or non-stale status record
burst on AW later than the cycle after the abort takes part.
Every subband of it that has no result yet gets exactly one stale record
with the abort's cause.

Gram, chol and prod each take their subbands from a wait of one entry. A
subband admitted to the array waits there for gram, one admitted to chol
waits for a chol slot, and one dispatched to prod waits for prod to take
it. Each of the three can take a subband of the aborted job from its wait
up to the cycle after the abort takes part, so each takes at most one
further subband of the job. Otherwise the subband leaves the wait in the
cycle after that, is not computed and gets a stale record. Scheduling
gives the passes that it returns.

* A read burst that fails the window check is not issued. Its subband is
  stale with cause window, the job is aborted and ERROR.window is set.
* A weight or exponent write that fails the window check is not issued. It
  sets ERROR.window and aborts the job with cause window.
* A read or write error response aborts the job with cause bus and sets
  ERROR.bus. A read error aborts the job without waiting for the other
  bursts of its fill.
* A subband that leaves the chol wait unfactored counts as a chol
  completion in the cycle in which it leaves, or, when chol reports a
  completion in that cycle, in the first later cycle in which chol reports
  none (Scheduling).
* A status record whose write fails the window check is dropped and never
  retried, ERROR.window is set and the job is aborted with cause window. The
  result stays in the job slot record.
* A subband whose job is aborted before its status record is issued gets a
  stale record with the abort's cause, even when some of its weight bursts
  were already issued.
* When several causes meet in one cycle, the job takes the first of: a
  window failure of a read, a bus failure of a read, a write error or window
  failure, the deadline, disable. A read error response takes part in the
  cycle after its R transfer, a read burst that fails the window check in
  the cycle after the check, a write error response in the cycle after its
  handshake, and a CTRL write that clears the enable in the cycle after it
  takes effect. A job keeps its first cause, and ERROR.deadline is set only
  when the deadline aborts a job that was not already aborted.

Disable
~~~~~~~

Clearing CTRL.enable aborts the running jobs with cause disable and drops
the descriptors still in the ring (head becomes the tail as it stood before
that cycle) without results or errors. A descriptor that is being validated
at that moment is dropped the same way.
A job that was taken but has not started is aborted the same way, and each
of its subbands gets a stale record with cause disable. These records may
be written while the aborted running job drains.
A descriptor written after the enable is cleared stays in the ring and is
taken once the carrier is enabled again.
Read data of bursts already issued is drained and discarded.
``bank_sel_o`` keeps its value.

Windows
-------

Each carrier has a current window of 4 KiB pages [base, limit).
Software writes the shadow WIN_BASE and WIN_LIMIT and then WIN_COMMIT, which
makes the shadow window current.
A WIN_COMMIT write is applied one cycle later than a write to a RW register
made in the same cycle.
A job taken in the cycle after the WIN_COMMIT write, which would copy a
NUM_SUB written in the same cycle as the commit, still uses the window
before the commit, and a job taken one cycle later uses the new window.
Every burst is checked before it is issued against the window in force when
its job's descriptor was taken, intersected with the current window.
A burst that leaves that intersection is never issued.
A burst never crosses a 4 KiB boundary. One that would is treated as
outside its window.
The check is made in the cycle before the burst is placed on its address
channel. A burst that already waits for AWREADY or ARREADY is issued even if
a later WIN_COMMIT excludes it, and it counts as issued before that commit.
A burst checked in the cycle after the WIN_COMMIT write (placed in the
cycle after that) is checked against the window before the commit and
counts as issued before it.

Scheduling
----------

Each carrier has an array share and an exact share (SHARES, 0 to 255),
which take effect at once.
The register block is owned by one trusted host, the radio unit's own
software, which acts for every operator, and the shares are that host's
allocation of the compute.
Isolation covers each carrier's channels, descriptors and reconfiguration
(enable, ring, window, thresholds, sigma^2 and target) as the host drives
them.

A carrier is backlogged when it holds a fetched subband that may be
computed now (its job is running and not aborted).
The engine serves backlogged carriers by a weighted deficit rule, stated
here as a window for each carrier.
Take 32 consecutive subbands admitted to a resource, of any carriers, and a
carrier with a nonzero share s that is backlogged from the first of these
admissions to the last, with every share unchanged over that span.
The backlog, aborts, disables and returns of every other carrier are free.
The terms of the window are:

========= ==================================================================
Term      Meaning
========= ==================================================================
S         sum of the nonzero shares of all carriers on the resource
w         s/S
T         array issue cycles between the first and the last admission
C         issue cycles of a four-term subband (584 in the large build and
          296 in the small)
O         array issue cycles charged to the carrier and not yet issued or
          returned at the last admission, at most 4 x C
Q         subbands admitted to chol whose completion has not reached the
          deficits by the last admission (in chol, or finished within the
          five or six cycles that a gain takes to reach the offered pick),
          at most 3
========= ==================================================================

On the array the carrier receives at least w x T - (2 - w) x C - O issue
cycles between the two admissions. On the exact path, whose admissions are
to chol, it receives at least 32 x w - (2 - w) - w x Q of the 32
subbands, so never fewer than 29 x w - 2.

The allowance has three parts:

* One subband, because a backlogged carrier can wait while its deficit is
  up to one subband below that of the carrier picked.
* The other carriers' part (1 - w) of a second subband, because the window
  can open right after the carrier's own charge, or as it joins level with
  the carrier just admitted and then loses the tie to a smaller share.
* O on the array and w x Q on the exact path, because a subband is charged
  its full cost at admission but counts as service only when it issues,
  and on the exact path the deficits gain only when chol finishes a
  subband.

With the shares of the isolation configuration, 40/20/20/20 (40/20 in the
small build), the window is tighter. Each of carriers 1 to C-1 that
stays backlogged over 32 admissions receives at least w x T - C - 4 x P
array issue cycles, where 4 x P is the product passes of its four contexts
(1,024 issue cycles in the large build and 512 in the small), and at least
32 x w - 1 of the 32 exact-path subbands. Carrier 0 has no such figure in
that configuration.

Both windows hold over every span in which the shares are unchanged, and
no window is stated across a share change. There the only guard is that
each deficit is held at the top of its register's range (CAP). Software
that writes a carrier's share low around each of its admissions and high
in between pushes that carrier's deficit to CAP and takes more than the
share while it stays there. Because the host owns the shares, it must
write them only to change its allocation.

A carrier with share 0 is served only when no carrier with a nonzero share
is backlogged.
A write to SHARES restarts nothing. A carrier that stops being
backlogged keeps its debt but not its credit. While it has received more
than the backlogged carriers it stays in the accounting until they catch
up, and otherwise its deficit is cleared. When it is backlogged again it
starts from its debt, or level with the carrier served least. A carrier
whose share is written to 0 is cleared at once.
Each deficit stays within 0 and NUM_CAR^2 x (NUM_CTX + 2) x C x 255 while
the shares are held, where NUM_CTX is the number of contexts of all
carriers and C is 1 for the exact path. For the array this is 42,888,960
in the large build and 3,019,200 in the small, below CAP, so the hold
never acts while the shares are held. Whatever the shares do, no deficit
leaves its register's range.

An abort of a carrier's own job, for any cause and a disable included,
ends that carrier's backlog, so no window spans it. The window holds again,
with the same allowance, over 32 admissions from any admission at which the
carrier is backlogged again. The subbands of the aborted job that were
admitted before the abort keep their charge. On the array each pass that
they will not issue is returned to the carrier, and on the exact path their
chol completions are gains of every kept carrier, as any completion is. A
subband that leaves the gram wait (Abort) thus returns its whole charge,
which is its Gram pass, its three series steps and its product pass. One
that leaves the prod wait returns its product pass, unless chol found it
singular and that pass was returned already. A subband that leaves the
chol wait unfactored counts as a chol completion in the cycle given under
Abort. No further allowance is needed, because the
carrier leaves with its debt and keeps it only until it has caught up, and
otherwise comes back level with the carrier served least. It therefore
starts the window no lower than right after one of its own charges, which
the second subband of the allowance covers.

O holds more than the subbands still on their way through the array, because
product passes can wait long.
A subband is charged its full four-term cost when it is admitted, and each
pass it will not issue is returned to its own carrier when that is known.
The product pass of a singular subband is returned only when chol reports
it, which can be thousands of cycles after the admission, and until then
the picks count that pass as service of its carrier. The same holds for
the product pass of a subband that waits in chol on the exact path.
A context is not filled again while it owes a pass, so a carrier owes at
most one product pass for each of its four contexts.
No other carrier is affected.
The missing credit sits only in the deficit of the carrier that was
charged, the other deficits move by their own gains and charges, and a
return lifts its carrier to where it would stand had the pass never been
charged, so the catch-up after it takes back only the service that carrier
was short of.

Requests that meet
------------------

================================================= ==========================================
Meeting                                           Outcome
================================================= ==========================================
AXI4-Lite read and write in the same cycle        both served, and the read returns the
                                                  value before the write
W1C write and a hardware set of the same bit      the bit stays set
Write to a RW register and a job intake           the intake copies the value before the write
Tail write and head advance in the same cycle     the tail is checked against the old head
Ring entry write in the take cycle or the next    the entry is owned, so the write is ignored
                                                  and sets ERROR.ring
WIN_COMMIT and a descriptor intake                an intake in the cycle of the write or the
                                                  next uses the window before the commit
WIN_COMMIT and a burst check                      a burst checked in the cycle after the
                                                  write (placed in the cycle after that)
                                                  uses the window before the commit and
                                                  counts as issued before it
Enable cleared and a descriptor in validation     the descriptor is dropped without results
                                                  or errors
Several abort causes of one job in one cycle      the job takes the first in the order
                                                  given under Abort
Enable cleared and a flip at the same strobe      a strobe up to the cycle after the CTRL
                                                  write takes effect still flips, then the
                                                  next job aborts
Slot strobe in the cycle TIME reaches DEADLINE    no flip, and the job is stale
Several carriers flip at one strobe               each flips on that edge
Jobs of several carriers expiring together        each is handled on its own
Two carriers' bursts ready together               issued in round-robin order, order free
Two carriers' records and weights to wr           order free
Records and weights of one job                    in the order its subbands finish, so
                                                  order free
================================================= ==========================================

Verification figures
--------------------

* Series accuracy: the series inverse, before the product, must lie
  within r^(N+1) / (1 - r) + 2^-11 of the float64 inverse of A in relative
  infinity norm on at least 99% of series subbands, counted over the series
  subbands of one run. This is the target.
  At the ports, with X_hw recovered from the output as
  (H0 H0^H)^-1 H0 W for the float H0 of the mantissas, and the float64
  inverse of A scaled column by column to the same normalization,
  ||X_hw - X_ref||_inf / ||X_ref||_inf must not exceed
  r^(N+1) / (1 - r) + 2^-11 + rho on at least 99% of them, counted the
  same way.
  Series subbands whose H0 H0^H is singular are left out of this figure at
  the ports.
  The term rho bounds what the rounding of W to 16-bit mantissas brings
  into X_hw through the recovery, with q = 2^(e_out - 15) the LSB of W and
  R = (H0 H0^H)^-1 H0: rho = K q ||R||_inf / (sqrt(2) ||X_ref||_inf), and a
  part at +-32767 is allowed q instead of q/2.
* Exact path with SIGMA2 zero: the leakage of H W between layers (largest
  off-diagonal power over the diagonal power of its column) is at most
  -40 dB for condition numbers of H0 H0^H up to 100.
* Exact path with sigma^2 (SIGMA2 zero included): where the condition
  number of A is at most 100 and that of H0 H0^H at most 1,000, every layer
  column of W is within 2^-8 in relative infinity norm of the float64
  weights H0^H (H0 H0^H + sigma^2 I)^-1 for the float H0 of the mantissas
  and the same sigma^2, scaled to the same column power. No figure is
  given for a rank-deficient H0. There H0^H cancels the large part of X
  outside the span of H0, so rounding X to 18-bit mantissas under one block
  exponent can alone put a column well outside 2^-8.
* Layer power: each column's power is within 2^-10 relative of P.
