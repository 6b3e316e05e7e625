=====================================
Lynton-BPD Interface Specification
=====================================

1. Function
===========

Lynton-BPD decodes the syndrome of a quantum LDPC memory with normalized
min-sum belief propagation. Detector rounds arrive on an AXI4-Stream input,
one round at a time. The block cuts them into sliding windows, decodes each
window against a parity-check matrix loaded at run time as a code table,
and returns one result record per window on an AXI4-Stream output. A record
carries the logical-observable flips of the corrections committed in that
window. Every window can run up to 16 ensemble legs that differ in their
memory strengths, and the lightest satisfying solution among the legs run
is reported. A window whose legs find no satisfying solution can be passed
to a localized ordered-statistics post-processor.

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Two builds exist. Their sizes are set by the following table.

=================================  ==========  ==========
Parameter                          Large       Small
=================================  ==========  ==========
Variables (error mechanisms)       4,096       1,024
Checks (detectors per window)      1,024       256
Edges                              24,576      6,144
Row weight, column weight          32, 12      32, 12
Observables                        64          64
Lanes                              32          8
Edge slots per cycle               256         64
Banks per plane                    32          8
Sweep steps (64 variables each)    64          16
Segment addresses (iteration)      256         256
Segment addresses (total)          512         512
=================================  ==========  ==========

Row and column weight limits are the specification's. Section 10 gives
what a table beyond them does.

2. Ports
========

2.1 Port list
-------------

The ports of ``lbp_top`` are listed in the following table. Every port is
synchronous to ``clk`` except ``rst_n``.

====================  =====  ======  ================================================
Port                  Dir    Width   Function
====================  =====  ======  ================================================
clk                   in     1       Core clock (450 MHz target)
rst_n                 in     1       Asynchronous reset, active low
s_syn_tvalid          in     1       Syndrome stream valid
s_syn_tready          out    1       Syndrome stream ready
s_syn_tdata           in     64      Detector bits, bit 0 first
s_syn_tuser           in     1       First beat of a job
s_syn_tlast           in     1       Last beat of a round
m_res_tvalid          out    1       Result stream valid
m_res_tready          in     1       Result stream ready
m_res_tdata           out    64      Result record beat
m_res_tlast           out    1       Last beat of a record
s_axil_awvalid        in     1       AXI4-Lite write address valid
s_axil_awready        out    1       AXI4-Lite write address ready
s_axil_awaddr         in     12      Byte address
s_axil_wvalid         in     1       Write data valid
s_axil_wready         out    1       Write data ready
s_axil_wdata          in     32      Write data
s_axil_wstrb          in     4       Write strobes
s_axil_bvalid         out    1       Write response valid
s_axil_bready         in     1       Write response ready
s_axil_bresp          out    2       Write response (always OKAY)
s_axil_arvalid        in     1       Read address valid
s_axil_arready        out    1       Read address ready
s_axil_araddr         in     12      Byte address
s_axil_rvalid         out    1       Read data valid
s_axil_rready         in     1       Read data ready
s_axil_rdata          out    32      Read data
s_axil_rresp          out    2       Read response (always OKAY)
m_axi_arvalid         out    1       Table read address valid
m_axi_arready         in     1       Table read address ready
m_axi_araddr          out    32      Byte address, 8-byte aligned
m_axi_arlen           out    8       Burst length minus one
m_axi_arsize          out    3       Always 3 (8 bytes)
m_axi_arburst         out    2       Always INCR (1)
m_axi_arid            out    4       Always 0
m_axi_rvalid          in     1       Read data valid
m_axi_rready          out    1       Read data ready
m_axi_rdata           in     64      Read data
m_axi_rresp           in     2       Read response
m_axi_rlast           in     1       Last beat of a burst
m_axi_rid             in     4       Read ID (ignored, must be 0)
irq                   out    1       Level interrupt, active high
====================  =====  ======  ================================================

2.2 Syndrome stream
-------------------

A round of R_d detectors is sent as ceil(R_d / 64) beats. Detector j of the
round is bit j mod 64 of beat j / 64. Bits above R_d in the last beat of a
round are ignored. TLAST is set on the last beat of every round and on no
other beat. TUSER is set on the first beat of every job and on no other
beat. A job of N_w windows consumes (N_w - 1) x C + W rounds, where W and C
come from the active context (section 5.2). Rounds for a job can be sent
before the job is pushed. They wait in a 64-beat ring and TREADY stays high
while the ring has room. A beat leaves the ring once every window that uses
it has been copied into one of two window buffers, and window w of the
running job is copied as its beats arrive once window w - 2 has handed its
record to the result stream.

A framing error is raised when TLAST is missing on the last beat of a round
or present on another beat, when TUSER is set on a beat other than the
first beat of a job, or when the first beat of a job lacks TUSER. The job
ends with an error record (section 7.3). The ingest then discards beats up
to, but not including, the next beat with TUSER set, which is taken as the
first beat of the next job. A TUSER beat that arrives while a job still
expects rounds ends that job with a framing error and is kept as the start
of the next job. A job's own first beat is never kept, even when the
error is found on it (a lost TLAST on a one-beat round), so the discard
starts after it.

2.3 Result stream
-----------------

Each window produces one record of 3 beats, followed by VARS / 64 dump beats
when the job asks for the solution dump. TLAST marks the last beat of the
record. Records leave in window order and job order. TVALID, once high,
stays high with stable TDATA and TLAST until TREADY. Backpressure stalls the
engine and never drops or reorders a record.

2.4 AXI4-Lite slave
-------------------

The register port takes one write and one read at a time, and a write and
a read can be in progress together. AW and W are accepted in either order,
and neither channel accepts again until the B response has been taken. The
write takes effect at the clock edge at which BVALID rises. A read returns
the register value of the cycle in which its address is accepted, and
RVALID rises in the next cycle. Address bits 1:0 are ignored. Partial
strobes update only the enabled bytes, and a CTRL write acts only when
WSTRB[0] is set. Unmapped addresses read as zero and ignore writes. Both
responses are always OKAY.

2.5 AXI4 read master
--------------------

The loader reads a table image of LOAD_WORDS 64-bit words from LOAD_ADDR.
It issues INCR bursts of ARSIZE 3 with at most 256 beats, never crossing a
4 KB boundary, with at most 4 bursts outstanding and ARID 0. Data must
return in order. RREADY is high whenever the block is out of reset, and a
beat that arrives while no load runs is accepted and dropped. Any RRESP
other than OKAY fails the load, and the loader still accepts every
outstanding beat before it reports the failure.

2.6 Reset
---------

``rst_n`` is asserted asynchronously and released synchronously through a
two-flop synchronizer inside the block, which releases the logic at the
second rising edge of ``clk`` after ``rst_n`` rises (the third when
``rst_n`` rises too close to an edge). While ``rst_n`` is low and until
that edge, s_syn_tready, s_axil_awready, s_axil_wready, s_axil_arready and
m_axi_rready are low, and m_res_tvalid, s_axil_bvalid, s_axil_rvalid,
m_axi_arvalid and irq are low. No port accepts or offers a transfer in that
time. The readies rise just after that edge, so a transfer offered in the
first cycle after ``rst_n`` rises is held by the master and accepted at
most four cycles after the rise.

Reset returns every register to its reset value, empties the job queue, the
syndrome ring and the result path, invalidates both contexts and abandons a
load in flight. A burst in flight on the read master is not completed. The
memory system must be reset with the block. RAM contents are not cleared,
and nothing reads a RAM word that has not been written since reset.

A reset in mid-traffic cuts every transfer in flight. A record whose last
beat has not been accepted is never completed, so the result sink must drop
a partial record. Beats held in the syndrome ring are lost, and the source
must start again with the first beat of a job (TUSER set). A register write
or read that has not received its response gets none, and the host must
reset its AXI4-Lite master with the block.

A reset in any step of the post-processor leaves nothing of it behind.
DEC_OSD returns to its reset value with the
post-processor disabled, and the window's record is never completed. A job
after the reset gives the records it would give after any other reset.

3. Number formats
=================

All LLR values have an LSB of 0.25 and are two's complement. The formats are
listed in the following table.

==========================  ========  ===========================================
Quantity                    Bits      Rule
==========================  ========  ===========================================
Prior lambda                8         -127 to 127; -128 is refused by the loader
Message R, Q8               8         Saturated to -127 to 127
Q = P - R                   13        Exact
Posterior P                 12        Saturated to -2047 to 2047
Flooding sum D              13        Exact (column weight 12 bounds it)
Normalization A             5         Factor A / 16, 0 to 31
Offset B                    4         0 to 15 LSBs
Memory strength g           8         Q1.7, -128 to 127 (g / 128)
Flip cost k                 12        Exact, -2047 to 2047
Post-processor metric dw    14        Exact, -8,128 to 8,128
Solution weight             20        Signed sum of lambda over set bits
==========================  ========  ===========================================

sat8(x) clamps x to -127..127 and sat12(x) clamps x to -2047..2047.
rnd(x / 2^k) is division rounded half away from zero: for x >= 0 it is
(x + 2^(k-1)) >> k, and for x < 0 it is -((-x + 2^(k-1)) >> k). These two
are the only rounding points.

The hard decision of a variable is 1 when its posterior is negative and 0
otherwise.

4. Decoding
===========

4.1 Check-node update
---------------------

For a row c with syndrome bit s_c and incoming Q8 values q_1 .. q_n in
edge order (segment by segment, slot 0 to 7 within a segment, invalid slots
skipped):

* The sign of q is 1 when q < 0. The row parity is s_c XOR the signs of all
  q_i.
* min1 and min2 start at 127 and the min1 index at none. Each magnitude abs(q_i) in edge
  order replaces min1 (moving the old min1 to min2) when it is strictly
  smaller than min1, and otherwise replaces min2 when it is strictly
  smaller than min2. Equal minima therefore keep the earlier edge as min1
  and make min2 equal to min1. A weight-1 row sends the normalized value of
  127.
* norm(m) = min(127, max(0, rnd(A x m / 16) - B)).
* R'_i has magnitude norm(min2) for the min1 edge and norm(min1) for every
  other edge. Its sign is the row parity XOR the sign of q_i. A zero
  magnitude gives 0.

4.2 Flooding iteration
----------------------

Each edge keeps a message R, which is 0 in the first iteration of every leg.
In a flooding iteration every row c reads the posterior P_v of each of its
variables, forms Q = P_v - R_cv and q = sat8(Q), and sends R'_cv by
section 4.1. The iteration adds R'_cv - R_cv of every edge into D_v and then
stores R'_cv as the new R_cv. When every row has been processed, each
variable takes P_v = sat12(P_v + D_v) and D_v = 0, unless the iteration has
converged.

During the iteration each row's parity is also taken over the hard
decisions of P as read (before the update), XORed with s_c. When every row
of the iteration section has parity 0 the iteration has converged. Its
update is skipped and the hard decisions of P are the leg's solution.

4.3 Layered iteration
---------------------

The iteration section is divided into layers by the LAYER_LAST descriptor
bit. Layers are processed in table order, and the last layer of an
iteration is followed by the first layer of the next one. Every row of a
layer reads the posteriors as they stand after all earlier layers, never
seeing a write of its own layer. For each edge it forms Q = P_v - R_cv and
q = sat8(Q) and sends R'_cv by section 4.1, and R'_cv becomes the new R_cv.
When the layer ends, every variable it touched takes P_v = sat12(P_v + S_v),
where S_v is the exact sum of R'_cv - R_cv over the layer's edges of v.
Within a layer, rows may share variables. As in flooding, R is 0 in the
first iteration of every leg.

Each variable's snapshot is its hard decision at the start of the
iteration, and a row's parity for convergence is the XOR of s_c and the
snapshots of its variables. When every row of an iteration has snapshot
parity 0, the iteration has converged and the snapshots are the leg's
solution. A converged iteration still completes its layer updates, so the
posteriors at the end of the leg include them.

A table with a single layer decodes the same posteriors as the flooding
order. It differs only at the end of a converged leg, where flooding skips
the update of the converged iteration.

An iteration takes L_IT cycles plus its hold cycles, which STAT_HOLDS
counts, and up to six more when no row of it has failed by the time its
last address is read, because the next iteration then waits until every
row has been checked. The read of an address holds while a variable of a
valid slot has a write pending from an earlier layer, the layers of the
previous iteration included, and passes in the cycle after the last such
write lands. Writes land in read order, at most one address a cycle.
Address k (from 0) of a group lands 7 + k cycles after the read of the
group's last address, or in the cycle after the write of the address read
before it if that is later. A group of n addresses read without a hold
therefore writes each address n + 6 cycles after reading it, and later
while a longer group before it is still writing. A table at the large
build's maximum size meets the target of 128 cycles an iteration only when
its layers keep these holds and that wait within 128 - L_IT.

4.4 Legs
--------

A window runs legs l = 0, 1, ... up to LEGS. Leg l runs iterations, in the
order set by DEC_MODE.ORDER, until it converges or until it has run CAP[l]
iterations (a cap of 0 counts as 1). The leg's candidate is:

* on convergence, the converged decision (section 4.2 in flooding order,
  the snapshots of section 4.3 in layered order), with an unsatisfied
  count of 0;
* at the cap, the hard decisions of P after the last iteration's update,
  with the unsatisfied count of that decision over every row of the
  iteration section, counted exactly after the last update has been
  written.

The candidate weight is the sum of lambda_v over every variable whose
candidate bit is 1 (the original prior, not the effective prior). A
candidate with an unsatisfied count of 0 is a satisfying solution.

Leg 0 starts with P_v = lambda_v. When l + 1 < LEGS, leg l + 1 starts
with the effective prior
P_v = sat12(lambda_v + rnd(g_v x (M_v - lambda_v) / 128)),
where M_v is P_v at the end of leg l (after its last update; in flooding
order a converged iteration leaves P unchanged, and in layered order it
completes its layer updates) and g_v is the memory strength drawn for v
(section 4.6). Messages restart from 0 in every leg.

4.5 Selection
-------------

Candidates are ranked by (unsatisfied count, weight), smaller first. A
candidate becomes the best only when it ranks strictly better than the best
so far, so the earlier candidate is kept on a tie. The first leg's
candidate always becomes the best. Legs stop after the leg that brings the
number of satisfying solutions to SOL_TARGET, or after leg LEGS - 1. The
window is converged when the best has an unsatisfied count of 0 and failed
otherwise. A failed window reports its best candidate. When the
post-processor runs, these rules apply after it (section 4.10).

4.6 Memory strengths
--------------------

Memory strengths come from 64 LFSR lanes, one for each sweep position k
(section 5.4). Each lane is a 32-bit Galois LFSR with the polynomial
x^32 + x^22 + x^2 + x + 1. One step computes out = state[0], then
state = (state >> 1) XOR (out ? 0x80200003 : 0).

At the start of every window, lane k is seeded with
state_k = SEED XOR (window_index << 16) XOR (k << 8) XOR 0x0000_00A5, using
the job seed and the window's index within the job; a state of zero is
replaced by 1.

A draw advances the lane 8 steps and forms u = sum of out_i << i over the
steps i = 0..7 (the first output is bit 0). The strength is
g = G_MIN + ((u x (G_MAX - G_MIN + 1)) >> 8), with G_MIN and G_MAX signed
and G_MAX >= G_MIN (if G_MAX < G_MIN, g = G_MIN). Draws are made only at the
end of a leg that is followed by another possible leg (l + 1 < LEGS), one
draw per lane per sweep step in step order, so leg l + 1 of window w always
sees the same strengths.

4.7 Post-processor
------------------

A window whose legs found no satisfying solution can be handed to a
localized ordered-statistics post-processor before it is committed. The
post-processor looks for a correction d on a small set of variables near
the unsatisfied rows, such that the best candidate corrected by d satisfies
every row of the iteration section. Its settings are held in DEC_OSD
(section 8.1). With ENABLE clear, the block decodes exactly as release 1.0,
record for record.

In sections 4.7 to 4.10, e is the best candidate after the selection of the
last leg (section 4.5), which can be the candidate of any leg, and P is the
posterior of the last leg run, leg LEGS - 1, after its last update (M_v of
section 4.4). With one leg, e is that leg's candidate, so e_v is the hard
decision of P_v. With several legs, e can come from an earlier leg and can
differ from the hard decisions of P.

The residual of row c of the iteration section is r_c = s_c XOR the XOR of
e_v over every variable in a valid slot of the row, where s_c is the row's
syndrome bit after the fold (section 6.1). U is the set of rows with
r_c = 1, and N_U, the number of rows in U, equals the unsatisfied count
of e. Rows of the commit section take no part in the post-processor.

The post-processor runs on a window when all of the following hold:

* ENABLE is set in the job's copy of DEC_OSD;
* no leg's candidate was satisfying, so every one of the LEGS legs ran to
  its cap and SOLUTIONS is 0;
* 0 < N_U <= OSD_MAX_UNSAT, where the first bound follows from the
  second condition;
* no error has ended the window.

A window that meets the first two conditions and has N_U above
OSD_MAX_UNSAT is skipped and reported as without the post-processor, with
OSD code 1 (section 7.4). A window whose legs end in a bank-conflict or
watchdog error gets its error record as in section 7.3 and is never
post-processed. The post-processor issues only segment addresses of the
iteration section, which the legs have already issued without a conflict.
Should an error still end the window while it is post-processed, the
window gets its error record as in section 7.3.

4.8 Local columns
-----------------

A radius-1 variable is a variable in a valid slot of a row of U. With a
radius of 2, a variable that is not a radius-1 variable is a radius-2
variable when it sits in a valid slot of a row of the iteration section
that holds a radius-1 variable. With a radius of 1 there are no radius-2
variables. Radius-1 and radius-2 variables are the marked variables.

Each marked variable v has the flip cost k_v = P_v when e_v = 0 and
k_v = -P_v when e_v = 1.

The sweep index of a variable is 64 x s + k, where s is its sweep step and
k its sweep position (section 5.5). For the variable in plane p, bank b and
entry i (section 5.1), s = (b / 8) x 16 + i and k = 8 x p + (b mod 8). In
the small build, where BANKS is 8, this gives s = i. The sweep index runs
from 0 to VARS - 1 and differs between any two variables, but it is not
the physical ID.

Marked variables are ranked by the key (class, k_v, sweep index), compared
field by field in that order, smallest first. The class is 0 for a
radius-1 variable and 1 for a radius-2 variable. k_v is compared as a
signed integer and the sweep index as an unsigned one. Every radius-1
variable therefore ranks ahead of every radius-2 variable, and two
variables of one class with equal k_v rank by sweep index, the lower
first. No two keys are equal.

V_MAX is 64 in both builds. The local set L holds the n = min(V_MAX,
number of marked variables) variables of lowest rank, and local column j
(0 <= j < n) is the variable of rank j. With fewer than 64 marked
variables every marked variable is local and n is below 64.

4.9 Local system
----------------

Each row c of the iteration section that holds a local variable in a valid
slot gives a local row. It is the n-bit vector a_c, whose bit j is 1 when
the row holds the variable of column j in at least one valid slot, and the
right-hand side r_c. Every row of U that holds no local variable gives an
all-zero local row with right-hand side 1. Other rows give no local row.
The local system is a_c . d = r_c over GF(2) for every local row, where d
is an n-bit vector.

A correction d changes only local variables, so a row without a local
variable keeps its parity, and a satisfied row with local variables has
r_c = 0. A solution d of the local system therefore makes e XOR d satisfy
every row of the iteration section. The system is inconsistent when no d
solves every local row, which is always the case when a row of U holds no
local variable. An inconsistent window is reported as without the
post-processor, with OSD code 2.

Column j of the system is bit j of every local row. Column j is a pivot
column when it is not in the span of columns 0 to j - 1, so column 0 is a
pivot column when it is nonzero. The pivot columns depend only on the set
of local rows and on the column order, never on the order in which the rows
are taken. The other columns are the free columns, f_1 < f_2 < ... in
column order.

In a consistent system every assignment of the free bits gives exactly one
solution. The candidates are:

* OSD-0, with every free bit 0;
* for each t of f_1 to f_m, where m = min(OSD_CS_ORDER, number of free
  columns), the order-1 candidate of t, which is the solution with d_t = 1
  and every other free bit 0.

There are 1 + m candidates, and an OSD_CS_ORDER of 0 gives OSD-0 alone.

The metric of a candidate d is dw = the sum over every column j with
d_j = 1 of -lambda_v when e_v = 1 and +lambda_v when e_v = 0, where v is
the variable of column j. lambda_v is the prior as loaded (section 5.5),
signed and in -127 to 127, which is the value that the candidate weight of
section 4.4 sums. Neither its magnitude nor an effective prior of a later
leg is used. dw therefore equals the weight of e XOR d minus the weight of
e. The chosen correction d* is the candidate with the smallest dw. On
equal dw, OSD-0 is chosen ahead of every order-1 candidate, and of two
order-1 candidates the one with the lower t.

4.10 Post-processed candidate
-----------------------------

The post-processed candidate is e' = e XOR d*, which differs from e only
in local columns. It is held in the candidate store that does not hold the
best. Its weight is the weight of e' by section 4.4, summed over every
variable of e' and never over what that store held before. Its
unsatisfied count is counted over every row of the iteration section, as
for a leg's candidate at its cap.

e' is then ranked against the best by section 4.5 and becomes the best
only when it ranks strictly better. The OSD code is 3 (solved) when it
becomes the best and 4 (not better) otherwise, in which case the best is
kept. The window is judged converged or failed on the best after this
ranking.

When no row holds one variable in two slots, a solution of the local
system leaves e' with an unsatisfied count of 0, which ranks ahead of the
best, so the code is 3. Code 4 can therefore appear only with a row that
holds a variable twice, whose local row bit is 1 while its parity counts
the variable twice.

The best after the post-processor is the reported solution. It is
committed, folded, reported and dumped as in sections 6.1 and 7.1, so a
solved window changes its observable flips and the fold into the next
window.

5. Code table
=============

5.1 Physical numbering
----------------------

The block knows variables only by their physical ID. A variable lives in
plane p (0..7), bank b (0..BANKS-1) and entry e (0..15), and its ID is
p x BANKS x 16 + b x 16 + e. The host compiler assigns every column of the
window's parity-check matrix one ID. Priors, observable masks and the
solution dump use physical IDs. A check is named by its window detector
index d = r x R_d + j, for detector j of round r of the window.

5.2 Image
---------

A table image is a sequence of 64-bit words in little-endian byte order. Its
sections are listed in the following table, in image order.

=====================  ===========================================  ===================
Section                Words                                        Content
=====================  ===========================================  ===================
Header                 8                                            Section 5.3
Segments               (L_it + L_cm) x (1 + 2 x LANES)              Section 5.4
Priors                 STEPS x 8                                    Section 5.5
Observables            STEPS x 65                                   Section 5.6
Trailer                1                                            CRC-32
=====================  ===========================================  ===================

STEPS is VARS / 64. The trailer holds in bits 31:0 the CRC-32 of every
earlier word, taken over the image bytes in order (the IEEE 802.3 CRC with
reflected input and output, polynomial 0x04C11DB7, initial value 0xFFFFFFFF
and final XOR 0xFFFFFFFF, the same as zlib's crc32). Bits 63:32 of the
trailer are written as zero and are ignored.

5.3 Header
----------

The header words are listed in the following table. Words 4 to 7 and
every bit not listed are reserved. Reserved bits are written as zero and
are ignored, but the CRC covers them.

=====  =======  ===========  ===============================================
Word   Bits     Field        Rule
=====  =======  ===========  ===============================================
0      31:0     MAGIC        0x5450424C
0      39:32    VERSION      1
0      47:40    LANES        Equal to the build's lane count
1      10:0     R_D          Detectors per round, 1 .. CHECKS
1      23:16    W            Rounds per window, at least 1
1      31:24    C            Commit rounds, 1 .. W
2      8:0      L_IT         Iteration section length, 1 .. 256
2      24:16    L_CM         Commit section length, 0 .. 512 - L_IT
3      31:0     WORDS        Image length including the trailer
=====  =======  ===========  ===============================================

The loader also requires W x R_D <= CHECKS, W x ceil(R_D / 64) <= 32 (the
ring keeps a whole window while the next one arrives), and WORDS equal to
both LOAD_WORDS and the length computed from the header. A header that
breaks a rule fails the load with a header error and no further word is
parsed, although every requested beat is still read. The shadow is then
invalid (section 8.5).

5.4 Segments
------------

The segment section holds, for every segment address a from 0 to
L_IT + L_CM - 1, one descriptor word followed by two words (low, high) of
the 128-bit segment word of each lane k in order. Addresses 0 .. L_IT - 1
form the iteration section, and the rest form the commit section.

The descriptor word holds GROUP_FIRST (bit 0), GROUP_LAST (bit 1) and
LAYER_LAST (bit 2), and its other bits are ignored. A row group is a run of
consecutive addresses from one GROUP_FIRST to the next GROUP_LAST, 1 to 32
addresses long, and holds one row per lane. All rows of a group start and
end together, and shorter rows are padded with empty segments. Every
section starts with GROUP_FIRST and ends with GROUP_LAST. LAYER_LAST is set
on the last address of each layer and on the last address of the iteration
section. A layer therefore holds whole row groups. The block ignores
LAYER_LAST on an address without GROUP_LAST, and always ends a layer at the
last address of the iteration section.

The 128-bit segment word has the fields in the following table.

===========  =========  ====================================================
Bits         Field      Meaning
===========  =========  ====================================================
12i+3:12i    ENTRY_i    Entry of the variable in slot i (i = 0..7)
12i+8:12i+4  BANK_i     Bank of the variable in slot i
12i+11       VALID_i    Slot i holds an edge
105:96       CHECK      Check index (iteration), fold target (commit)
111          ROW_VALID  The lane holds a row in this group
===========  =========  ====================================================

The loader reads only the low log2(BANKS) bits of BANK_i and the low
log2(CHECKS) bits of CHECK, so the small build reads bits 12i+6:12i+4 and
103:96. Every other bit of the segment word is ignored.

Slot i of every segment holds a variable of plane i. A row therefore needs
at least as many segments as its most crowded plane. Within one segment
address, no two valid slots of the same plane (same slot i) in different
lanes may name the same bank. The block checks this rule on every issued
address and ends the job with a bank-conflict error when it is broken.
ROW_VALID and CHECK must be equal in every segment of a row, and a lane
without a row has ROW_VALID clear and no valid slot. Rows of one group may
share variables, as long as every segment address keeps the bank rule, so a
shared variable sits at different addresses in the two rows.

A commit-section row is a fold row. It lists the commit variables of one
check of the window's buffer region, and CHECK names that check's detector
index in the next window (d - C x R_d).

5.5 Priors
----------

Priors are listed by sweep step s (0 .. STEPS - 1), 8 words a step, 8 priors
a word. Byte i of word j of step s is the prior of sweep position
k = 8j + i. Position k of step s is the variable in plane k / 8,
bank (s / 16) x 8 + (k mod 8) and entry s mod 16. A prior of -128 fails the
load with a prior error.

5.6 Observables
---------------

For every sweep step s, 64 words hold the 64-bit observable masks of
positions k = 0..63 in order, and a 65th word holds the commit flags, bit k
for position k. Observable o is flipped by variable v when bit o of v's mask
is set. A variable with its commit flag set belongs to the window's commit
region.

6. Window flow
==============

6.1 Windows and folds
---------------------

Window w of a job covers rounds w x C .. w x C + W - 1 of the job. Its
syndrome bit d = r x R_d + j is detector j of job round w x C + r, XORed
with the fold bit d of window w - 1 when w > 0. Window 0 has no fold.

After window w is decoded, its reported solution e, the best after
selection and any post-processing, is committed. For a window that is not
the last of its job, the fold vector is the parity of e over every fold
row, XORed into bit CHECK of the fold vector (several rows can target one
bit), and the observable flips are the XOR of the masks of every
variable with e_v = 1 and its commit flag set. The last window of a job
has no fold and uses every variable with e_v = 1, whatever its commit flag,
so its buffer region is committed too.

6.2 Sequencing
--------------

A job starts when the job queue is not empty, no job is running, no swap is
pending and the active context is valid. Its descriptor is popped and the
decoder settings (section 8.3) are latched. For each window the block
assembles the syndrome, initializes P from the priors, runs legs, selects,
post-processes when section 4.7 calls for it, commits and emits the
record. The next window's syndrome is assembled while the current one
decodes. The job ends with the record of its last window or with an error
record.

6.3 Context swap
----------------

A swap request (CTRL.SWAP) with a valid shadow context lands at the first
window boundary at which every window that has started has been
committed, so it can land before a running job's first window. When a job
is running and the shadow's R_D, W or C differ from the active context's,
the swap waits for the end of the job. A window decodes on the context
that is active when its first leg starts. That is once its syndrome is
complete and, under result backpressure, can be before the previous record
has left (section 8.6). After the swap the new context is active and the
old one becomes the shadow, marked invalid.

A swap request is rejected with a SWAP_REJECTED error while
STATUS.SHADOW_VALID reads 0 (the shadow is invalid or a load is running),
while a swap is already pending, and when a load is accepted in the same
CTRL write. A swap completes with the SWAP_DONE interrupt, which is set in
the cycle in which SWAP_PENDING clears. SHADOW_VALID and ACTIVE_VALID show
the swap one cycle before SWAP_PENDING clears. With no job running,
SWAP_DONE is set two cycles after BVALID of the CTRL write rises.

7. Result record
================

7.1 Beats
---------

Beat 0 of a record holds the fields in the following table.

=======  ==========  ======================================================
Bits     Field       Meaning
=======  ==========  ======================================================
15:0     JOB_ID      Job ID from the descriptor
31:16    WINDOW      Window index within the job
32       CONVERGED   The reported solution satisfies every check
33       FAILED      The reported solution leaves a check unsatisfied
34       ERROR       The job ended with an error in this window
35       LAST        Last record of the job
36       DUMP        Solution dump beats follow
39:37    OSD         Post-processor outcome (section 7.4)
44:40    LEGS        Legs run (0 on an error record)
59:48    ITERATIONS  Iterations run over all legs (0 on an error record)
=======  ==========  ======================================================

Beat 1 holds the 64 observable flips, bit o for observable o.

Beat 2 holds the fields in the following table.

=======  ==========  ======================================================
Bits     Field       Meaning
=======  ==========  ======================================================
19:0     WEIGHT      Weight of the reported solution (signed)
42:32    UNSAT       Unsatisfied checks of the reported solution
47:43    SOLUTIONS   Satisfying legs found
51:48    CODE        Error code (section 7.3), 0 when ERROR is clear
=======  ==========  ======================================================

All other bits are zero. When the job's DUMP flag is set and the record is
not an error record, beats 3 .. 2 + VARS / 64 follow. Dump beat j holds the
solution bits of physical IDs 64j .. 64j + 63, bit i for ID 64j + i.

7.2 Counting
------------

ITERATIONS counts iterations run by every leg, in either order, including a
converged one. The evaluation pass is not counted. LEGS counts legs run.
SOLUTIONS counts legs whose candidate was satisfying.

The passes of the post-processor count in neither ITERATIONS nor LEGS, and
SOLUTIONS counts legs only. WEIGHT, UNSAT, the observable flips and the
dump describe the reported solution, which is the post-processed candidate
when the OSD code is 3 and the best candidate of the legs otherwise.
CONVERGED is set and FAILED clear exactly when UNSAT is 0, on every record
that is not an error record. A window solved by the post-processor
therefore has CONVERGED set, FAILED clear, UNSAT 0, SOLUTIONS 0 and LEGS
equal to the job's LEGS.

7.3 Errors in a job
-------------------

The errors that end a job are listed in the following table.

=====  ==============  ======================================================
CODE   Error           Raised when
=====  ==============  ======================================================
1      Bank conflict   An issued segment address breaks the bank rule
2      Watchdog        Segment issue is held (by the interlock, a full
                       pipeline or the post-processor's row collector) for
                       more than 128 consecutive cycles
3      Framing         Section 2.2
=====  ==============  ======================================================

A legal table never holds a read for more than 69 cycles. While the
post-processor gathers the local rows of section 4.9, it also holds the
issue whenever a lane's row buffer could overflow, for at most LANES + 4
consecutive cycles (36 in the large build and 12 in the small build). The
watchdog counts both holds, so it is raised only by a table outside the
rules of section 5.4.

On a bank conflict or watchdog error, the segments already issued finish, no later
segment is issued, and the record of the window being decoded is an error
record. This holds for the pass over the commit section as well. A conflict
found there replaces the record of the window being committed, although its
legs ended normally, and its fold is not applied. The last window of a job
issues no commit-section address, so a bank conflict there is not found.
On a framing error, windows whose syndrome was complete before the error
are decoded and reported normally, and the window whose rounds were
arriving gets the error record instead. An error record has ERROR, LAST
and CODE set, JOB_ID and WINDOW filled in, and every other field zero, and
it never has dump beats. The job ends, the matching ERR_STATUS bit is set,
and JOB_DONE and JOB_ERROR are both raised. Remaining rounds of the job are
discarded as in section 2.2. The next job starts from a clean state.

7.4 Post-processor outcome
--------------------------

The OSD field of beat 0 takes the codes in the following table. Codes 5
to 7 are not used.

=====  ==============  ======================================================
Code   Outcome         Window
=====  ==============  ======================================================
0      Not run         ENABLE clear, a leg found a satisfying solution, or an
                       error record
1      Skipped         Unsatisfied count of the best above OSD_MAX_UNSAT
2      Inconsistent    The local system has no solution (section 4.9)
3      Solved          The post-processed candidate became the best
4      Not better      The post-processed candidate did not rank strictly
                       better than the best (section 4.10)
=====  ==============  ======================================================

With codes 0, 1, 2 and 4, every field of the record except OSD, every dump
beat and the fold are what they would be with ENABLE clear.

8. Registers
============

8.1 Map
-------

The registers are 32 bits wide and listed in the following table. Access
types are RO (read only), RW, W1C (write 1 to clear) and WO (write only,
reads as zero).

========  ==============  ======  ======================================================
Offset    Name            Access  Fields
========  ==============  ======  ======================================================
0x000     ID              RO      0x4C425044
0x004     BUILD           RO      [7:0] LANES, [15:8] VARS / 64, [23:16] CHECKS / 64,
                                  [31:24] REVISION, 0x10 (release 1.0)
0x008     CTRL            WO      [0] LOAD, [1] SWAP, [2] PUSH
0x00C     STATUS          RO      [0] JOB_ACTIVE, [1] LOAD_BUSY, [2] SHADOW_VALID,
                                  [3] ACTIVE_VALID, [4] SWAP_PENDING, [7:5] QUEUE_COUNT
0x010     IRQ_STATUS      W1C     [0] JOB_DONE, [1] JOB_ERROR, [2] LOAD_DONE,
                                  [3] LOAD_ERROR, [4] SWAP_DONE
0x014     IRQ_ENABLE      RW      Same bits as IRQ_STATUS, reset 0
0x018     ERR_STATUS      W1C     [10:0] sticky error bits (section 8.2)
0x01C     ERR_FIRST       RO      [3:0] bit index plus one of the first error
0x020     LOAD_ADDR       RW      [31:3] image byte address, [2:0] read as zero
0x024     LOAD_WORDS      RW      [19:0] image length in words
0x030     DEC_NORM        RW      [4:0] A (reset 12), [11:8] B (reset 0)
0x034     DEC_MODE        RW      [0] ORDER (0 layered, 1 flooding, reset 1),
                                  [11:8] LEGS - 1 (reset 0), [20:16] SOL_TARGET (reset 1)
0x038     DEC_GAMMA       RW      [7:0] G_MIN, [15:8] G_MAX (signed, reset 0)
0x03C     DEC_OSD         RW      [0] ENABLE (reset 0), [8] RADIUS - 1 (reset 1),
                                  [20:16] CS_ORDER (reset 16),
                                  [30:24] MAX_UNSAT (reset 64)
0x040     DEC_CAP0        RW      [8i+7:8i] CAP[i], i = 0..3 (reset 16 each)
0x044     DEC_CAP1        RW      CAP[4..7]
0x048     DEC_CAP2        RW      CAP[8..11]
0x04C     DEC_CAP3        RW      CAP[12..15]
0x050     JOB_ID          RW      [15:0] job ID of the staged descriptor
0x054     JOB_WINDOWS     RW      [15:0] window count N_w
0x058     JOB_SEED        RW      [31:0] LFSR seed
0x05C     JOB_FLAGS       RW      [0] DUMP
0x080     STAT_JOB        RO      [15:0] job ID of the last ended job
0x084     STAT_WINDOWS    RO      Records emitted, error records included
0x088     STAT_ITERS      RO      Sum of the records' ITERATIONS
0x08C     STAT_LEGS       RO      Sum of the records' LEGS
0x090     STAT_SAT        RO      Converged windows
0x094     STAT_FAIL       RO      Failed windows
0x098     STAT_LATENCY    RO      Largest window latency in cycles
0x09C     STAT_HOLDS      RO      Interlock hold cycles
0x0A0     STAT_IN_STALL   RO      Cycles with s_syn_tvalid high and s_syn_tready low
                                  since the previous job end (section 9)
0x0A4     STAT_OUT_STALL  RO      Cycles with m_res_tvalid high and m_res_tready low
0x0A8     STAT_OSD_RUN    RO      Post-processed windows
0x0AC     STAT_OSD_SAT    RO      Windows solved by the post-processor
0x0B0     BACKLOG         RO      [6:0] beats waiting in the syndrome ring (live)
========  ==============  ======  ======================================================

Registers reset to zero unless the table says otherwise, and DEC_OSD
resets to 0x40100100. Writable fields read back as written. SOL_TARGET
values of 0 count as 1 and values above 16 count as 16. In DEC_OSD the
radius is RADIUS - 1 plus one. CS_ORDER gives OSD_CS_ORDER, legal from 0
to 16, and values above 16 count as 16. MAX_UNSAT gives OSD_MAX_UNSAT,
legal from 1 to 64, and 0 counts as 1 and values above 64 count as 64.
BUILD reads 0x10041008 in the small build and 0x10104020
in the large build. SHADOW_VALID reads 0 while LOAD_BUSY is set. The STAT
counters saturate at 0xFFFFFFFF.

8.2 Interrupt and errors
------------------------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.
JOB_DONE is raised when any job ends, and JOB_ERROR as well when the job
ended with an error. Both are set in the cycle in which JOB_ACTIVE clears
and the STAT registers take the job's values (section 9). LOAD_DONE or
LOAD_ERROR is set in the cycle in which LOAD_BUSY clears and, after a load
that passes, SHADOW_VALID sets. A W1C write that meets a new event of the
same bit in the same cycle leaves the bit set.

The ERR_STATUS bits are listed in the following table. ERR_FIRST reports a
bit as its index plus one.

===  ==============  ================================================  ==========
Bit  Name            Raised when                                       Interrupt
===  ==============  ================================================  ==========
0    CONFLICT        A job ends with a bank-conflict error record      JOB_ERROR
1    WATCHDOG        A job ends with a watchdog error record           JOB_ERROR
2    FRAMING         A job ends with a framing error record            JOB_ERROR
3    QUEUE_FULL      A push finds the job queue full                   None
4    BAD_DESCRIPTOR  A push finds JOB_WINDOWS zero or no valid active  None
                     context
5    HEADER          A load breaks a header rule (section 5.3)         LOAD_ERROR
6    PRIOR           A load meets a prior of -128                      LOAD_ERROR
7    CRC             A load's trailer does not match its CRC           LOAD_ERROR
8    RRESP           A load receives an error response                 LOAD_ERROR
9    SWAP_REJECTED   A swap request is rejected (section 6.3)          None
10   LOAD_REJECTED   A load request is rejected (section 8.5)          None
===  ==============  ================================================  ==========

A job error bit is set two cycles before JOB_DONE and JOB_ERROR, and a
load error bit in the same cycle as LOAD_ERROR. A rejected request sets
its bit in the cycle in which BVALID of its CTRL write rises and has no
other effect. ERR_STATUS bits are sticky and cleared only by writing 1.

ERR_FIRST holds the code of the first error raised while ERR_STATUS was
all zero. A write that clears only some of the bits still set leaves
ERR_FIRST unchanged, even when it clears the bit that ERR_FIRST names. A
write that clears every bit still set makes ERR_STATUS count as all zero
in its own cycle, so ERR_FIRST then takes the code of an error raised in
that cycle, or zero when there is none. Two errors raised in the same
cycle while ERR_STATUS is zero record the lower bit index.

8.3 Decoder settings
--------------------

DEC_NORM, DEC_MODE, DEC_GAMMA, DEC_OSD and DEC_CAP0..3 are copied when a
job starts and hold for the whole job, post-processing included. A write
during a job takes effect at the next job start.

8.4 Job descriptor and queue
----------------------------

JOB_ID, JOB_WINDOWS, JOB_SEED and JOB_FLAGS stage a descriptor. Writing 1
to CTRL.PUSH copies it into a 4-entry queue. A push is rejected, leaving the
queue unchanged, when the queue is full (QUEUE_FULL error) or when
JOB_WINDOWS is zero or no active context is valid (BAD_DESCRIPTOR error).
A push that meets both conditions raises both errors. Staging registers
can be rewritten at any time, and a push takes their values in the cycle
of the write.

8.5 Loads
---------

Writing 1 to CTRL.LOAD starts a load of the shadow context from LOAD_ADDR
and LOAD_WORDS. A load request while a load is running or a swap is
pending is rejected with LOAD_REJECTED. The shadow is marked invalid when
the load starts, and valid only when every word has been parsed, every
check passed and the CRC matched. A load ends with LOAD_DONE or LOAD_ERROR
and, on an error, the matching ERR_STATUS bit. A load reports one error:
RRESP when any beat returned an error response, and otherwise the first of
HEADER, PRIOR and CRC in image order. After a header or prior error every
beat of LOAD_WORDS is still read, and only an RRESP error stops new bursts.
A LOAD_WORDS value below 8 is a header error. The active context keeps
decoding throughout.

A load that ends with LOAD_ERROR leaves the shadow invalid. Words that it
read before or after the error may have been written into the shadow, but
none of them can reach a decode. Every swap request is rejected with
SWAP_REJECTED until a later load passes, and the active context is left
as it was. A load that passes writes every word that decoding reads for
its own header: the header fields, segment addresses 0 to
L_IT + L_CM - 1, and every prior, observable mask and commit flag.
Addresses at or above its L_IT + L_CM are never read. After the swap, the
records of every window therefore depend only on the image of the last
load that passed, whatever earlier loads into the same context wrote,
failed or not.

8.6 Simultaneous requests
-------------------------

A CTRL request is judged on the values that STATUS shows in the cycle
before BVALID of its write rises, together with the other requests of the
same write. A change that STATUS first shows in the cycle in which BVALID
rises comes too late for it, except a job start, which pops the queue
first. The outcomes where two requests meet are listed in the following
table.

=========================================  ==============================================
Case                                       Outcome
=========================================  ==============================================
PUSH and a job start in one cycle          The start pops first, so a full queue takes
                                           the push
PUSH, LOAD and SWAP in one CTRL write      Handled in the order LOAD, SWAP, PUSH, so an
                                           accepted LOAD makes the SWAP rejected
SWAP while a load runs                     The swap is rejected (the shadow is invalid)
SWAP as a load passes                      The swap is rejected when BVALID rises in or
                                           before the cycle in which LOAD_DONE is set, and
                                           accepted after it
SWAP after a failed load                   The swap is rejected until a load passes
                                           (section 8.5)
LOAD while a swap is pending               The load is rejected
LOAD as a load ends or a swap completes    The load is rejected when BVALID rises in or
                                           before the cycle in which LOAD_DONE, LOAD_ERROR
                                           or SWAP_DONE is set
SWAP and a job start in one cycle          The job starts, and its first window decodes
                                           on the new context unless its first leg started
                                           before the swap request took effect or the swap
                                           waits for the end of the job (section 6.3)
SWAP and PUSH with no active context       The push is rejected (BAD_DESCRIPTOR) and the
                                           swap proceeds, because the swap has not yet
                                           made the shadow active
SWAP while a record waits under result     The swap can complete before the record
backpressure (same R_D, W and C)           leaves, and the record belongs to the old
                                           context. The next window decodes on the new
                                           context if its first leg has not started when
                                           the request takes effect, and otherwise the
                                           window after it. The ports do not show which
SWAP while a window is post-processed      The post-processor reads the active context,
                                           so the swap waits for the window boundary
                                           after that window (section 6.3)
W1C write and a new event on one bit       The bit stays set
Write clearing ERR_STATUS and a new error  ERR_FIRST takes the new error's code
Read and write of one register             The read returns the value of the cycle in
                                           which its address is accepted (section 2.4)
Register write while a job runs            Staging and settings registers take the value,
                                           and the running job keeps its copy. A DEC_OSD
                                           write while a window is post-processed
                                           therefore changes nothing in the job
Statistics read while a job ends           Every STAT register changes in the same cycle,
                                           so a read returns the values of the previous
                                           job or of the ending job, never a mix
Syndrome beats for a job not yet pushed    Held in the ring, and TREADY drops when it is
                                           full
Result backpressure at a window boundary   The next window's first leg capture waits until
                                           the record, dump included, has left
Result backpressure while a window is      The post-processed candidate is written only
post-processed                             after the previous record, dump included, has
                                           left
Framing error while a window decodes       The decoding window finishes normally,
                                           post-processing included
=========================================  ==============================================

9. Statistics
=============

Statistics count over the job and are copied into the STAT registers when
a job ends (normally or with an error). A job ends in the cycle in which
the last beat of its last record is accepted. The STAT registers,
JOB_ACTIVE and JOB_DONE show the end five cycles later, all in the same
cycle, and a queued job starts in that cycle unless a swap is pending
(section 6.2), so JOB_ACTIVE reads 0 for that one cycle and shows the new
job from the next.

STAT_OUT_STALL counts the cycles in which a record of the job is offered
and not accepted. STAT_IN_STALL counts the cycles with s_syn_tvalid high
and s_syn_tready low after the cycle in which the previous job ended, up to
and including the cycle in which the job ends. After a reset it counts from
the first cycle in which s_syn_tready is high. Every input stall before the
end of the last job is therefore counted in exactly one job, the next one
to end, including the cycles in which beats wait for a job that has not
been pushed yet, as the window latency counts them.

The window latency is the number of cycles from the acceptance of a
window's last syndrome beat to the acceptance of the last beat of its
record. It includes any time the beat waited in the syndrome ring, even
before its job started. The latency of a window that the post-processor
runs on includes the cycles that it adds (below), and so does
STAT_LATENCY, the largest window latency of the job. A window whose record
a framing error replaced never received its last beat and has no latency.
BACKLOG is live.

STAT_OSD_RUN counts the job's records with OSD code 2, 3 or 4, and
STAT_OSD_SAT those with code 3. A window solved by the post-processor
counts in STAT_SAT, and STAT_FAIL counts the windows that are still failed
after it.

The post-processor lengthens the decode of a window that it runs on. At the
large build's maximum size (24,576 edges, column weight 12), with a radius
of 2 and OSD_CS_ORDER 16, it adds at most 2,048 cycles from the selection
after the last leg to the start of the window's commit (section 6.1), and
the later windows of the job start correspondingly later. A skipped window (OSD code
1) adds no more than that. A window in which a leg found a satisfying
solution takes the same number of cycles with ENABLE set as with ENABLE
clear, and with ENABLE clear every window takes the cycles of release 1.0.

10. Limits and assumptions
==========================

The host must keep the table consistent with section 5.4. A bank conflict
is detected on an address that is issued (section 7.3). CHECK values
outside the window, or section markers that do not match the header
lengths, are not detected and give undefined records, but never hang the
block.

The loader does not check the row and column weights. A variable can carry
at most 15 edges, because the interlock counts the pending reads of each
variable in 4 bits. A variable with more than 15 edges wraps its count,
and the records of such a table are undefined, as is whether its jobs end.
Tables with column weights of 13 to 15, or with rows over weight 32, are
outside the specification and no test loads them.

11. Status
==========

This is release 1.0 of the block (REVISION 0x10 in BUILD). Both decoding
orders, one or more legs, selection, commit, the loader and the host
interface are built in both builds. The tests and proofs run on them are
given in the Lynton-BPD Verification Plan.

The post-processor of sections 4.7 to 4.10, DEC_OSD, the OSD field of the
record and the statistics STAT_OSD_RUN and STAT_OSD_SAT have been added to
the RTL of both builds since release 1.0. REVISION stays 0x10 until the
next release.
