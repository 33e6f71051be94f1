.. ============================================================================
.. ecc.rst
.. RS(72,64) encoder and errors-and-erasures decoder
.. ============================================================================

###########################
Stikine-HBMC ECC (stk_ecc)
###########################

1 Design
========

Every 64-byte line is stored with eight Reed-Solomon check bytes. Each channel
has one encoder (``stk_ecc_enc``) on the write path after the merge and one
decoder (``stk_ecc_dec``) on the read path after the PHY. The encoder is a
parallel XOR network with one register stage. The decoder is a pipeline that
accepts one codeword in every cycle, never stalls, and returns every codeword
after the same number of cycles with its status and tag beside the data, so
response order is kept. It corrects any mix of e symbol errors and f erased
lanes with 2e + f <= 8.

The decoder computes syndromes, starts the key equation from the erasure
locator of the active erasure mask, runs the reformulated inversionless
Berlekamp-Massey algorithm of the reference thesis on Reed-Solomon decoder
design (section 4.3, the new inversionless algorithm) with two iterations per
stage, and finishes with a parallel Chien search, Forney error values and the
checks that classify the word. The erasure locator is built by a small
sequential unit whenever a new mask is loaded, and it is double-buffered so
that no codeword in flight changes mask.

The modules are listed below.

===================== ======================================================
Module                Contents
===================== ======================================================
``stk_ecc_pkg``       Field arithmetic, generated constant tables, stage types
``stk_ecc_enc``       Encoder and poison marking
``stk_ecc_dec``       Decoder pipeline, valid, tag and data delay
``stk_ecc_syndrome``  S1..S8 by constant-multiplier XOR networks
``stk_ecc_erasure``   Erasure locator unit and its two banks
``stk_ecc_init``      Shifted key-equation start and poison test
``stk_ecc_bm_stage``  Two key-equation iterations and a register
``stk_ecc_chien``     Locator and evaluator at every lane
``stk_ecc_correct``   Checks, status and one lane unit per data lane
``stk_ecc_forney``    Error value, correction and data register of a lane
===================== ======================================================

2 Code
======

The code is RS(255,247) over GF(2^8) shortened to RS(72,64). The field
polynomial is x^8 + x^4 + x^3 + x^2 + 1 (0x11D), the primitive element is
alpha = 0x02, and the generator is g(x) = (x - alpha^1)(x - alpha^2) ...
(x - alpha^8). The code is systematic and its minimum distance is 9.

The 576-bit word (``stk_word_t``) is divided into 72 byte lanes as follows.
Bit l of the erasure mask (``stk_lane_mask_t``) erases lane l.

============== ================= =============== ============== ============
Lane l         Word bits         Byte            Coefficient    Locator X
============== ================= =============== ============== ============
0 to 63        8l+7 : 8l         data byte l     x^(8+l)        alpha^(8+l)
64 to 71       8l+7 : 8l         check byte l-64 x^(l-64)       alpha^(l-64)
============== ================= =============== ============== ============

The check bytes are the remainder of the data polynomial divided by g(x), so
the data sits at x^8 to x^71 and the check bytes at x^0 to x^7.

3 Encoder
=========

``stk_ecc_enc`` registers ``{check, data_i}`` one cycle after ``valid_i``
(``stk_ecc_pkg::ENC_LATENCY`` = 1). When ``poison_i`` is set, the poison
pattern P of section 6 is XORed into the check bytes. Its ports are listed
below.

============ ====== ================= =====================================
Port         Dir    Type              Function
============ ====== ================= =====================================
clk_i        in     logic             Clock
rst_ni       in     logic             Asynchronous reset, active low
valid_i      in     logic             Line to encode
data_i       in     stk_data_t        512 data bits
poison_i     in     logic             Store the line poisoned
tag_i        in     tag_t             Carried to tag_o
valid_o      out    logic             Codeword valid, one cycle later
word_o       out    stk_word_t        Codeword
tag_o        out    tag_t             Tag of the codeword
============ ====== ================= =====================================

4 Decoder
=========

4.1 Ports
---------

The decoder ports are listed below. ``tag_t`` is a type parameter.

================ ====== ================= =====================================
Port             Dir    Type              Function
================ ====== ================= =====================================
clk_i            in     logic             Clock
rst_ni           in     logic             Asynchronous reset, active low
erasure_mask_i   in     stk_lane_mask_t   Mask to adopt, at most 8 bits set
erasure_load_i   in     logic             One-cycle pulse, adopt erasure_mask_i
erasure_busy_o   out    logic             A new erasure locator is being built
erasure_full_o   out    logic             The active mask has 8 lanes
valid_i          in     logic             Codeword in
word_i           in     stk_word_t        Received codeword
tag_i            in     tag_t             Carried to tag_o
valid_o          out    logic             Result valid
data_o           out    stk_data_t        Corrected or received data (4.6)
status_o         out    stk_ecc_status_t  Class and counts (4.6)
tag_o            out    tag_t             Tag of the result
================ ====== ================= =====================================

4.2 Timing
----------

A codeword presented with ``valid_i`` in cycle t is returned with ``valid_o``
in cycle t + 8 (``stk_ecc_pkg::DEC_LATENCY``). The limit of the specification
is 12 cycles, and the decoder refuses to elaborate a longer pipeline. The
stages are listed below.

===== ===================== ==================================================
Cycle Stage                 Work
===== ===================== ==================================================
1     Syndromes             S1..S8, zero flag, bank select captured
2     Initialization        Shifted window of Gamma(z)S(z), poison test
3-6   Key equation          Iteration slots 0..7, two per stage
7     Chien search          Locator roots, Forney numerator and divisor
8     Correction            Error values, checks, status, output register
===== ===================== ==================================================

4.3 Erasure mask
----------------

The decoder keeps two banks of erasure state, each holding Gamma(z), its
reversed form, the erasure count f and the erasure-eliminated syndromes of P.
One bank is active. A codeword captures the number of the active bank in the
cycle it enters and reads that bank one cycle later, so a codeword decodes
wholly with the mask that was active when it entered.

When ``erasure_load_i`` is asserted in cycle L, the unit restarts from
Gamma(z) = 1 and multiplies in one factor (1 + X z) per cycle, taking the
lowest erased lane first. ``erasure_busy_o`` is high in cycles L+1 to L+1+f.
At the end of cycle L+1+f the built state is written into the inactive bank,
which becomes active, so codewords entering in cycle L+2+f or later use the new
mask. Codewords entering in cycle L or while ``erasure_busy_o`` is high use the
previous mask. ``erasure_full_o`` follows the active bank and changes in the
same cycle as the mask.

A load while ``erasure_busy_o`` is high restarts the build with the newer mask,
and the mask of the interrupted load is never used. A load in the cycle in
which a build would complete also restarts it. Reset makes the empty mask
active in both banks and clears ``erasure_busy_o``. The mask must have at most
8 bits set. The register unit guarantees this, and an assertion checks it.

4.4 Key equation
----------------

The syndromes are S_j = sum over lanes of r_l X_l^j for j = 1..8, and
S(z) = S_1 + S_2 z + ... + S_8 z^7. With f erased lanes,
Gamma(z) = prod (1 + X_k z) over the erased lanes. The shifted registers start
at coefficient f of Gamma(z)S(z), so the discrepancy is always read from
YDelta_0:

* YDelta_i = Ytheta_i = [Gamma(z)S(z)]_(f+i) for i = 0..7. The window is
  computed without a shifter as sum over p of Gamma_r,p S_(i+p+1), where
  Gamma_r(z) = z^f Gamma(1/z) is built beside Gamma(z).
* sigma(z) = B(z) = Gamma(z), gamma = 1, control k = 0.

Slot r (r = 0..7) is active when r >= f. Slots below f pass their registers
through unchanged. An active slot, with delta = YDelta_0, performs:

* sigma(z) <- gamma sigma(z) + delta z B(z)
* YDelta_i <- gamma YDelta_(i+1) + delta Ytheta_i, with YDelta_8 = 0
* if delta /= 0 and k >= 0: B(z) <- sigma(z), Ytheta_i <- YDelta_(i+1),
  gamma <- delta, k <- -k - 1
* otherwise: B(z) <- z B(z), k <- k + 1

Each coefficient costs one multiplier pair and one add, and two slots in
series form one stage. In an active slot r the degrees of sigma and B are at
most r, so the multipliers for coefficients above r + 1 are left out. The
control k counts from slot f and equals (r - f) - 2(L - f) for the errata
length L, so k >= 0 is the erasure-adjusted update rule 2L <= r + f. After slot
7 the errata locator is Lambda(z) = sigma(z), its length is
L = (8 + f - k) / 2, and YDelta holds Omega_h(z), the high half of
Lambda(z)S(z) = Omega(z) + z^8 Omega_h(z).

The shifted start matters. Registers started at [Gamma(z)S(z)]_0 read a wrong
discrepancy from slot f on, and a word with five erased lanes, all wrong, and
no other error then ends with a locator of the wrong degree and fails to
decode.

4.5 Chien search and error values
---------------------------------

Lambda(z) is evaluated at X_l^-1 for all 72 lanes as an even half and an odd
half, and lane l is a root when the two are equal. The errata value of data
lane l is

   Y_l = X_l^-9 Omega_h(X_l^-1) / Lambda_odd(X_l^-1)

where Lambda_odd(z) = z Lambda'(z) is the odd half. The constant scale of the
inversionless locator cancels. The division uses a 256-entry inverse table.
Each of the 64 data lanes has its own ``stk_ecc_forney``, which multiplies the
numerator by the inverse of the divisor, adds the value to a root lane and
registers the corrected or received byte as ``stk_ecc_correct`` selects.
Check lanes are searched for roots but not corrected, because only data is
returned.

4.6 Checks and status
---------------------

A word passes when all three checks hold:

* the number of roots among the 72 lanes equals deg Lambda,
* k >= 0 after slot 7, which is 2(L - f) + f <= 8,
* deg Lambda = L, with erasures included in both.

A root outside the 72 lanes leaves the root count below the degree, so the
first check also covers it. The third check closes the following case. A word
with S1 = s and S2..S8 = 0, plus one channel error of value Y at X, has
S1 = s + Y X and S_j = Y X^j. The key equation ends with Lambda(z) = 1 + X z
and length 2, of degree 1 with one root in range, and only the degree against
the length rejects it.

The class is chosen in the order below, and ``status_o`` carries it with the
counts shown.

================== =================================== ========== ======== =========== ==========
``ecc_class``      Condition                           errors     erasures outside     data_o
================== =================================== ========== ======== =========== ==========
ECC_CLEAN          S1..S8 are zero                     0          f        0           received
ECC_POISON         f <= 7 and the poison test matches  0          f        0           received
ECC_UNCORRECTABLE  a check fails                       0          f        0           received
ECC_CORRECTED      all checks hold                     L - f      f        L - f > 0   corrected
================== =================================== ========== ======== =========== ==========

For a corrected word, errors is the number of corrected symbols outside the
erased lanes (the roots of Lambda outside them), erasures is f of the mask the
word was decoded with, and outside is set when any correction lies outside the
erased lanes. Corrections inside erased lanes are not counted in errors.

5 Uncorrectable patterns
========================

A pattern beyond 2e + f <= 8 is reported uncorrectable unless the received word
lies within 2e' + f <= 8 of another codeword, in which case it is decoded to
that codeword, as by any bounded-distance decoder. Such patterns cannot be
detected by the code. The reference decoders (galois and reedsolo) decode the
same patterns to the same codewords, and the testbench counts them. The rates
measured for random beyond-capacity patterns are listed below, from
``make test-ecc-long`` (four seeds).

Each pattern has e channel errors of random value outside the erased lanes and
random values in the erased lanes. With b the largest e for which 2e + f <= 8,
e is drawn uniformly from b + 1 to b + 7.

==== ======== ========================= =======
f    Patterns Decoded to another word   Rate
==== ======== ========================= =======
0    4921     1                         0.02 %
1    1436     0                         0 %
2    1493     4                         0.3 %
3    1480     0                         0 %
4    1909     70                        3.7 %
5    1714     2                         0.1 %
6    1667     401                       24.1 %
7    1621     5                         0.3 %
8    1759     1759                      100 %
==== ======== ========================= =======

The rate is low when 8 - f is odd, because one syndrome is left over to check
the result. At f = 8 no redundancy is left and every word decodes.

6 Poison
========

6.1 Pattern
-----------

A line stored poisoned is encode(data) with P XORed into its check bytes. P is
listed below, check byte 0 first (``stk_ecc_pkg::POISON_CHECK``). Its syndromes
are S1..S7 = 0 and S8 = 1.

=========== ==== ==== ==== ==== ==== ==== ==== ====
Check byte  0    1    2    3    4    5    6    7
=========== ==== ==== ==== ==== ==== ==== ==== ====
P           0x31 0x40 0x15 0x0A 0x23 0x17 0x58 0x92
=========== ==== ==== ==== ==== ==== ==== ==== ====

The code is a generalized Reed-Solomon code, so every codeword divided lane by
lane by fixed column multipliers is the evaluation of a polynomial of degree
below 64 at the 72 locators. P is the word with zero data whose quotient is
the product of (x - X) over the 64 data locators, a polynomial of degree
exactly 64. A difference of the two has degree 64 and at most 64 roots, so a
poisoned line differs from every codeword in at least 8 lanes. No word can be
farther, because any 64 lanes determine a codeword. All nonzero multiples of P
share this property, and the scale is fixed by S8 = 1.
``dv/ecc/gen_ecc_tables.py`` builds P with galois, checks both degree facts
by interpolation, and writes P and the other constant tables into
``stk_ecc_pkg`` (``make ecc-tables``). ``make test-ecc`` fails when the
committed tables differ from the generator.

6.2 Recognition
---------------

The decoder compares coefficients f to 7 of Gamma(z)S(z) (the
erasure-eliminated syndromes) with the same coefficients for P, which the
erasure unit builds for the active mask. These terms do not depend on the
values in erased lanes. At f = 8 no term is left, so poison cannot be
recognized, and a poisoned line then decodes as erasures and is reported
corrected. ``erasure_full_o`` reports this state.

Outside the f erased lanes a poisoned line is at least 8 - f lanes from every
codeword. With e channel errors outside the erased lanes, the guarantees are
listed below.

====================== =====================================================
Region                 Outcome for a poisoned line
====================== =====================================================
e = 0, f <= 7          ECC_POISON
e >= 1, 2e + f <= 7    ECC_UNCORRECTABLE, never CLEAN, CORRECTED or POISON
2e + f >= 8, f <= 7    Not guaranteed: POISON, UNCORRECTABLE or CORRECTED
f = 8                  Never POISON, decoded as erasures (CORRECTED, or
                       CLEAN if the erased lanes happen to cancel P)
====================== =====================================================

The largest e for which a poisoned line is never reported clean or corrected
is shown below for each f.

============= === === === === === === === === ====
f             0   1   2   3   4   5   6   7   8
============= === === === === === === === === ====
largest e     3   3   2   2   1   1   0   0   none
============= === === === === === === === === ====

A clean codeword never matches the poison test, because P leaves at least one
nonzero eliminated syndrome whenever f <= 7, and a correctable pattern never
matches it either.

7 Verification
==============

The testbench (``dv/ecc``) is class-based SystemVerilog run in Verilator. It
drives one decoder and one encoder, each with a 32-bit tag, from vectors that
``dv/ecc/gen_vectors.py`` writes at test time into ``build/ecc``. Expected
codewords, data and status come from galois (RS(255,247) with the field
polynomial 0x11D, alpha = 2 and c = 1, shortened to 72 symbols) and from
reedsolo (fcr = 1, prim = 0x11D, generator 2), never from the RTL. galois
encodes every vector and decodes the words without erasures, reedsolo decodes
the words with erasures, and the two must agree where both decode. The poison
class follows the rule of section 6.2, computed with galois arithmetic. Every
scoreboard check compares data, status and tag in order and the latency of
every codeword.

The vector sets are listed below.

================================= ============================================
Set                               Contents (CI counts, seed 1)
================================= ============================================
Correctable sweep                 Every (e, f) with 2e + f <= 8, 240 each,
                                  erased lanes zero, random or mixed
Beyond capacity                   1500 patterns with 2e + f > 8
Poison                            40 per f = 0..8, random erased-lane values
Poison region                     40 per (e, f) with e >= 1, 2e + f <= 7
Poison outside the region         12 per (e, f) with 2e + f >= 8, f <= 7
Degree against length             24 words with S = (s, 0, ..., 0) plus one
                                  error (section 4.6)
Encoder                           2000 lines, a quarter poisoned
================================= ============================================

The driver groups codewords by mask and loads each new mask while the last
codewords of the previous group are still in flight, so every load meets
codewords in the pipeline. Some loads are replaced while the build is
running. Traffic alternates between back-to-back phases and phases with random
gaps. Three resets are applied in mid-traffic, after which the lost codewords
are sent again and the first cycle out of reset carries an access. The test
fails if any of these scenarios did not occur, if any (e, f) pair or any
f <= 7 with poison recognized is missing, or if a vector is left unchecked.
The RTL assertions are enabled.

The results are listed below.

========================= ================================= ===================
Target                    Run                               Result
========================= ================================= ===================
``make test-ecc``         seed 1, 8700 decoder and 2000     PASS, latency 8
                          encoder vectors                   on every codeword
``make test-ecc-long``    seeds 2 to 5, 26100 decoder and   PASS on every seed,
                          6000 encoder vectors each         latency 8
========================= ================================= ===================

8 Implementation
================

Both modules were synthesized with ``tag_t`` = ``logic`` by the OpenROAD flow
on ASAP7 (``make synth SYN_TOP=stk_ecc_dec`` and
``make synth SYN_TOP=stk_ecc_enc``) with the shared constraints: a 2,777 ps
clock (360 MHz) and 30 percent of the period at most and 5 percent at least
for the delays of every input and output port. Timing is taken before
placement with ideal wires and clock, at the slow corner (WC) for setup and
the fast corner (BC) for hold, and the reset net is excluded until it is
buffered by placement. ``make synth`` fails on a negative setup slack and
reports the hold slack without enforcing it. The results are listed below.

============== ======== ========== ============ ============ ===========
Module         Cells    Area       Setup slack  Hold slack   Worst path
                        (um^2)     (WC, ps)     (BC, ps)
============== ======== ========== ============ ============ ===========
stk_ecc_dec    121420   15925      +1014.6      +30.8        word_i to
                                                             syndrome
stk_ecc_enc    9271     1590       +1365.4      +130.3       data_i to
                                                             check byte
============== ======== ========== ============ ============ ===========

Both worst paths start at an input port with its 833 ps external delay and run
through the constant-multiplier XOR tree of the first stage. The worst setup
slack of the decoder by endpoint stage is listed below.

===================== =============
Endpoints             Slack (WC)
===================== =============
``u_syndrome``        +1014.6 ps
``u_erasure``         +1454.8 ps
``u_correct`` lanes   +1608.1 ps
``g_bm[2]``           +1629.8 ps
``g_bm[1]``           +1634.5 ps
``u_correct``         +1640.8 ps
``g_bm[3]``           +1641.5 ps
``u_init``            +1675.8 ps
``g_bm[0]``           +1710.2 ps
``top``               +1899.6 ps
``u_chien``           +1948.9 ps
===================== =============

The ``top`` row holds the valid, tag and data delay beside the stages, and
the lanes row the 64 ``stk_ecc_forney`` units of the correction stage.

These figures are taken before placement, so they include no wire delay.
The encoder and every decoder stage are also laid out as units of their own
by ``make pnr``, the Berlekamp-Massey stages by the last of the four and
the correction stage by one of its 64 lanes
(``stk_ecc_forney``), and the figures after routing are listed in the
README's layout table.
