Algorithm specification
=======================

This document fixes the arithmetic of Noddy-RACH. The RTL and the C++
reference model both follow it, and they must agree bit for bit wherever a
value is defined here. The method is the one of the multi-dwell
preamble acquisition paper (sections II and III), with the frequency-offset
argument for repetition from the 3GPP contribution on RACH frequency offset
and repetition, and the window-wide threshold of the 3GPP contribution on
cyclic-shift RACH with an implicit message.

All integers are two's complement. ``x >>> k`` is an arithmetic shift right
(floor division by 2^k), and ``sat32(x)`` clamps x to the signed 32-bit range
[-2^31, 2^31-1] unless an unsigned range is stated.

Preamble and codes
------------------

A word of signature s is N_W chips long. Its chip n (0 <= n < N_W) is
``g[n] * w_s[n mod 16]``. A preamble is R words followed by the closing unique
word (CUW), whose chip n is ``g[n] * w_s[n mod 16] * q[n]``. Every word,
including the CUW, restarts the codes at n = 0.

Gold sequence
~~~~~~~~~~~~~

The gateway Gold sequence is the sum of two maximal-length sequences of a
preferred pair of degree 13. Each generator is a 13-bit register ``r[12:0]``
that outputs ``r[0]`` and then shifts right, entering the feedback bit at
``r[12]``.

.. list-table::
   :header-rows: 1

   * - Generator
     - Polynomial
     - Feedback bit
     - State at chip 0
   * - A
     - x^13 + x^4 + x^3 + x + 1
     - r[0] ^ r[1] ^ r[3] ^ r[4]
     - 13'h0001
   * - B
     - x^13 + x^10 + x^9 + x^7 + x^5 + x^4 + 1
     - r[0] ^ r[4] ^ r[5] ^ r[7] ^ r[9] ^ r[10]
     - gateway code (GOLD_CODE, 1 to 8191)
   * - Cover
     - x^13 + x^5 + x^2 + x + 1
     - r[0] ^ r[1] ^ r[2] ^ r[5]
     - 13'h1fff

The chip bit is ``b[n] = A.r[0] ^ B.r[0]`` and ``g[n] = 1 - 2*b[n]``. The
cross-correlation of A and B over a full period takes the three values -1,
-129 and 127, so the 8191 gateway codes give 8191 distinct Gold sequences.
The nd_pkg functions ``gold_a_step``, ``gold_b_step`` and ``cover_step``
implement one step of each register.

Walsh rows
~~~~~~~~~~

``w_s[p] = (-1)^popcount(s & p)`` for s, p in 0 to 15. This is row s of the
Sylvester Hadamard matrix, so the fast Hadamard transform of 16 phase sums
gives all 16 signatures.

QPSK cover
~~~~~~~~~~

The cover index of chip n is ``k[n] = {C.r[1], C.r[0]}`` and the cover is
``q[n] = j^k[n]``. The CUW detector despreads by ``conj(q[n])``, which maps a
sample (I, Q) to (I, Q), (Q, -I), (-I, -Q) and (-Q, I) for k = 0, 1, 2 and 3.

Segment-start table
~~~~~~~~~~~~~~~~~~~

The table holds the three register states at chips ``128*j`` for j = 0 to 31.
Entry 0 is the state at chip 0. It is built by stepping the registers 3,968
times from the chip-0 state, which takes 3,968 cycles plus a few of pipeline
after GOLD_CODE is written.

Sample format and AGC
---------------------

Each AXI4-Stream beat carries one complex sample, I in TDATA[11:0] and Q in
TDATA[27:16], each a signed 12-bit integer x. The other TDATA bits are
ignored. A carrier's beats alternate between the even and the odd sample of a
chip, starting with the even sample after the carrier restarts.

Requantization uses the carrier's gain g (unsigned, 4 integer and 12
fraction bits).

.. code-block:: text

   t = (x * g) >>> 13
   u = clamp(t, -8, 7)
   v = 2*u + 1

The stored 4-bit level is u, and its value v is an odd integer from -15 to 15.
A zero input gives v = +1.

The AGC measures ``acc = sum(|v_I| + |v_Q|)`` over blocks of 256 samples,
counted from the carrier's restart. With the target T (AGC_TARGET, unsigned
4.4 format, the desired mean of ``|v|`` per component), ``tgt = T << 5``. At the
end of each block:

.. code-block:: text

   if acc > tgt + (tgt >> 3):  g = g - (g >> 4)
   elif acc < tgt - (tgt >> 3): g = min(g + (g >> 4), 65535)

The new gain applies from the first sample of the next block. At a restart g
is loaded from AGC_GAIN_INIT. With AGC_FREEZE set, g stays at AGC_GAIN_INIT.

Ring buffers
------------

A chip is 16 bits: I and Q of the even sample in bits [3:0] and [7:4], I and
Q of the odd sample in bits [11:8] and [15:12]. A ring word holds 16 chips,
chip c in bits [16c+15:16c]. A carrier's ring holds ``2*N_W + 96`` chips, so
its chip counted from the restart ``a`` sits at ring chip ``a mod (2*N_W +
96)``, ring word ``(a mod (2*N_W+96)) >> 4``. Each completed chip writes its
whole ring word, and the chips of that word that have not been written since
the word was opened read as zero.

Slots
-----

A carrier counts the chips it has completed since its restart. Slot k starts
at chip ``S_k = F + OFFSET + k*N_W``, where F is the anchor and OFFSET the
carrier's WINDOW_OFFSET. The anchor is the chip count at the carrier's restart
(0) or at the last frame tick. The timing hypotheses of slot k are the
half-chip offsets h = 0 to 191 from the slot start, so the search of slot k
reads the samples at half-chip positions ``2*S_k + 2n + h``.

Pair value
----------

Every correlation, in the search and in verification, is chip-matched: chip n
at hypothesis x is correlated with the mean of the two samples that the chip
spans at that hypothesis.

.. code-block:: text

   v_x[n] = (r[2n+x] + r[2n+x+1]) / 2

Each part of a sample value is odd, so the sum of two is even and the halving
is exact. Each part of v_x[n] is an integer from -15 to 15, zero and even
values included, and needs five signed bits. The rings keep the 4-bit levels,
and the pair value is formed where it is used.

Search statistic
----------------

For slot k, hypothesis h, signature s and segment l of M chips (L = N_W/M
segments), with r[i] the sample value v at half-chip position ``2*S_k + i``:

.. code-block:: text

   A_l(h,p) = sum over n in segment l with n mod 16 = p of v_h[n] * g[n]
   z_l(h,s) = sum over p of w_s[p] * A_l(h,p)

A is a complex integer of at most 10 bits a component (32 chips of at most 15
at M = 512), and z of at most 14 bits. The result is exact, whatever order the
hardware adds in. The search of slot k reads the samples up to half-chip
``2*N_W + 190`` of the slot, which is chip ``S_k + N_W + 95``.

Block floating point
~~~~~~~~~~~~~~~~~~~~

The 16 values z_l(h,0..15) of one hypothesis and segment share one exponent.
e is the smallest integer e >= 0 for which every real and imaginary part c of
the 16 values satisfies ``-128 * 2^e <= c <= 127 * 2^e``. Each part becomes
an 8-bit mantissa ``m = (c + (e > 0 ? 2^(e-1) : 0)) >>> e``, which always lies
in [-128, 127]. The exponent is at most 6.

DPDI
~~~~

For l = 1 to L-1, with ``m_l = a + jb`` and ``m_(l-1) = c + jd`` and
exponents e_l and e_(l-1):

.. code-block:: text

   D_re = a*c + b*d
   D_im = b*c - a*d
   S_re = sat32(S_re + (D_re << (e_l + e_(l-1))))
   S_im = sat32(S_im + (D_im << (e_l + e_(l-1))))

S starts at zero for each word. The statistic is the magnitude approximation
of S.

Magnitude approximation
~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   hi = max(|S_re|, |S_im|)      (33-bit unsigned)
   lo = min(|S_re|, |S_im|)
   T  = min(hi + (lo >> 2) + (lo >> 3), 2^32 - 1)

T is an unsigned 32-bit statistic. The same rule gives every statistic in
the block.

Verification statistics
~~~~~~~~~~~~~~~~~~~~~~~

Verification word w of a context (w = 1 to R) starts at chip
``B_w = S_k + w*N_W`` of the carrier, where k is the search slot that created
the context. For an offset d in {-1, 0, +1} (early, on-time, late) and a code
c in {word, CUW}:

.. code-block:: text

   z_l = sum over n in segment l of v'_(h+d)[n] * g[n] * w_s[n mod 16] * cov(n)

where v' is the pair value of the samples r'[i] at half-chip positions
``2*B_w + i``, so the three offsets read the four samples ``r'[2n+h-1]`` to
``r'[2n+h+2]`` of chip n, and cov(n) is 1
for the word code and conj(q[n]) for the CUW code. Each z_l is normalized on
its own (the exponent rule above, over its two parts), and the DPDI and the
magnitude rules are those of the search. This gives six statistics a word:
T_E, T_O and T_L for the word code and U_E, U_O and U_L for the CUW code, in
the same units as the search. The Cpre statistic of the word is
``max(T_E, T_O, T_L)`` and the CUW statistic is ``max(U_E, U_O, U_L)``. The
on-time word-code sum S_O (complex) is kept for the frequency estimate.

Noise estimator
---------------

Each completed search job of a carrier gives 3,072 statistics T(h,s). Let N be
the estimate before the job, X the exclusion factor (EXCLUSION, unsigned 4.4,
at least 3.0) and F the floor (NOISE_FLOOR).

.. code-block:: text

   limit = min((N * X) >> 4, 2^32 - 1)
   C = sum(T > limit ? N : T)          (censored, 44 bits)
   U = sum(T)                          (uncensored, 44 bits)
   E = count(T > limit)
   mean(x) = min((x * 43691) >> 27, 2^32 - 1)

``mean`` divides by 3,072 with a relative error below 1e-5. The estimate is
then updated as follows, in order.

1. If the carrier has no valid estimate (the first completed job after a
   restart), ``N = max(F, mean(U))`` and the estimate becomes valid.
2. If E > 1,536, the level has risen past the censoring, so
   ``N = max(F, mean(U))``.
3. Otherwise ``N = max(F, N + ((mean(C) - N) >>> K))``, where K is
   NOISE_SHIFT and the difference is signed.

A job in case 1 or 2 releases no candidates. The thresholds are
``Th_Cpre = min((N * XI_CPRE) >> 4, 2^32-1)``,
``Th_ver = min((N * XI_VER) >> 4, 2^32-1)`` and
``Th_CUW = min((N * XI_CUW) >> 4, 2^32-1)``, with XI_CPRE, XI_VER and XI_CUW in
unsigned 4.4. The search compares with Th_Cpre, and verification compares its
Cpre statistic with Th_ver and its CUW statistic with Th_CUW. A search job is compared with the thresholds in force when it
starts. A verification word is compared with those in force when its
statistics reach the controller. A dropped search job leaves the estimate
unchanged.

A restart discards the carrier's search job as soon as it takes effect. The
statistics of the job's passes that leave the search after the restart are
ignored, so the job changes neither the estimate nor the candidates, releases
nothing and renews no tombstone. A restart during the release of a job's
candidates ends the release at once. No further candidate of the job is
presented to the controller, and the rest are not counted as dropped. A pair's
job ends at the restart of either branch.

Peak rules
----------

A statistic T(h,s) of a job becomes a candidate when all of the following
hold.

1. T(h,s) > Th_search (below), and the carrier had a valid estimate when the
   job started.
2. It is a local maximum over h for signature s: ``T(h,s) > T(h-1,s)`` when
   h > 0, and ``T(h,s) >= T(h+1,s)`` when h < 191. On a plateau the lower h
   wins.
3. It is not a cross-signature sidelobe: ``T(h,s) >= (SIDELOBE * Tmax) >> 8``,
   where Tmax is the largest T(h',s') over h' in h-1 to h+1 (within 0 to 191)
   and all 16 signatures.
4. It survives merging. A local maximum (rule 2 alone) of the same signature
   at h-2 with a T greater or equal, or at h+2 with a greater T, removes it.
5. It is not owned. Its position ``pos = (2*S_k + h) mod 2*N_W`` is compared
   with every live context and every tombstone of the same carrier and
   signature. It is owned when the circular distance modulo 2*N_W is at most 2
   half-chips. An owned candidate renews the tombstone that owns it (see the
   controller rules).

Of the candidates that remain, the eight with the largest T are released, in
descending T (ties go to the lower h, then the lower s). The others are
counted as dropped candidates. A job whose noise update took case 1 or 2
releases nothing, counts no dropped candidate and renews no tombstone. When
several entries own a candidate, live contexts are checked before
tombstones, and only one entry is renewed. The renewals of a job are applied
when its candidates are released, once for each tombstone however many of the
job's candidates it owned. A tombstone that expires or is cleared before then
is not renewed. Neither is an entry in which a new tombstone has been placed
after the ownership check read the entry for the candidate: the hit belonged
to the tombstone that was replaced, and the new one keeps its own expiry.

Search threshold
~~~~~~~~~~~~~~~~

Rule 1 compares each statistic of a job with a threshold that is raised
above Th_Cpre by the strongest preamble the carrier is known to hold.

.. code-block:: text

   ref       = max(Tprev, Lmax)
   Th_search = max(Th_Cpre, (NEARFAR * ref) >> 12)

NEARFAR is the carrier's near-far ratio (CFG3, unsigned, in units of
2^-12). The product needs 44 bits and the result fits in 32. ref and
Th_search are fixed with Th_Cpre, when the job's first statistic reaches the
peak manager, about one pass (N_W + 25 cycles) after the job starts. With
NEARFAR = 0, Th_search equals Th_Cpre.

Tjob is the largest T(h,s) of a job over its 192 hypotheses and 16
signatures, owned cells and cells that fail rules 2 to 5 included. Tprev
of a job of slot k is the Tjob of the carrier's job of slot k-1 (the slot
that starts N_W chips earlier) if that job completed, and 0 otherwise. A job
whose noise update took case 1 or 2 still counts as completed. A job that
was dropped, or discarded by a restart, leaves the next job a Tprev of 0.
Statistics leave the search in the order of its passes, so the job of slot
k-1 has always completed or been dropped when the first statistic of slot k
arrives. After a job that lost a pass to its deadline, Tprev is either 0 or
the largest statistic of the passes that ran.

Lmax is the largest Cpre level (see the controller rules) of the carrier's
live contexts at that moment, and 0 when it has none. A context that is
created or ends, or whose level changes, within 256 cycles before it may or
may not be counted.

Controller rules
----------------

A released candidate takes the lowest-numbered free context once it fits in
the live weight (below). The context records the carrier, signature, h, slot k, pos, and ``PW = 1, MD = 0``. At the
end of each verification word w it applies these rules in order.

1. If the CUW statistic > Th_CUW and the CUW statistic > the word's Cpre
   statistic, the context ends in PTI.
2. Otherwise, if w = R and the Cpre statistic > Th_Cpre, the context ends as a
   reject (running).
3. Otherwise, if w = R, it ends in MDP.
4. Otherwise, if the Cpre statistic > Th_ver, PW is incremented.
5. Otherwise MD is incremented, and if MD > N_MD the context ends as a reject
   (missed).

Rule 2 covers a context that was created at a cell before a preamble started
there. With N_MD >= R - 1 such a context is never rejected as missed, and a
preamble that starts at its cell later is still running when the context
reaches word R. Its last word then passes Cpre without passing CUW. A real
preamble that was found in its first word reaches word R on its unique word,
whose Cpre statistic is that of noise. The running reject gives no report and
places no tombstone, so the search of the same word period finds the rest of
the preamble, and its unique word ends that new context in PTI with a slot
inside the preamble. Rule 2 compares with Th_Cpre, the search threshold before
any near-far raise, because only a word that the search can find again is
worth giving up the report for. With Th_ver, the noise of a missed unique word
would end about one real preamble in twelve of those that miss their CUW with
no report.

A running reject reaches the controller before the search of the same word
period checks a candidate at its cell for ownership. The context's last block
is ready once chip ``S + N_W + floor(h/2)`` is written (S the first chip of
the word, so at most ``S + N_W + 95``), and a context that has caught up is served within the
wait bound of the verification worst case below, about 1,500 cycles with its
lane and the controller pipeline. The search job of that word period starts
only once the last chip of its window, ``S + N_W + 95`` at h 191, is
written, and a
statistic at h leaves the search at the end of the pass that holds h, N_W + 25
cycles a pass after the job starts. The later h is, the less the job start
trails the context's last chip and the more passes precede h's statistic, so
at 5.12 Mcps and N_W 1024 the check of a candidate at h comes at least 4,196
cycles after the chip that makes the context's last block ready (four passes
at h 190 and 191), and later at every other N_W and chip rate. A candidate at
the cell of a running reject is therefore never suppressed by that context.

When the Cpre statistic passes under rule 4, and on the final word of a PTI
ending, the context adds the word's early, on-time and late statistics and its
on-time DPDI sum to its accumulators (unsigned 32-bit saturating for the
magnitudes, signed 36-bit for the sum). Each word's sum lies in [-2^31,
2^31 - 1] in each part, and only verification words 1 to R (R at most 16) add
to it, so the 36-bit sum never overflows. On the PTI word these are the CUW-code
values U_E, U_O, U_L and the CUW on-time sum. The report's Cpre level is the
Cpre statistic of the last word that passed rule 4 (zero if none), and its
CUW level is the CUW statistic of the final word.

After the rules, two live contexts of one carrier converge when their
positions are within 2 half-chips (circular, modulo 2*N_W), their signatures
differ, and one's latest Cpre statistic is below ``(SIDELOBE * c) >> 8`` of
the other's latest Cpre statistic c. The weaker ends as a reject (duplicate).
The check runs at every word end of either context, and only contexts with at
least one completed word take part. The scaled value ``(SIDELOBE * c) >> 8``
of a context is formed at that context's own latest word end, with the
SIDELOBE in force then. A write to SIDELOBE therefore applies to each context
from its next word end, and until then the check scales that context's
statistic by the value it had before. Word ends are taken in the order in
which their statistics reach the controller. That order follows lane
dispatch, so it is not fixed for any two word ends of one carrier, whatever
chips they are due at, and the outcome of the check between them can go
either way. A word whose context has been ended as a duplicate by the word
taken just before it is discarded.

Every context also keeps a Cpre level. It is set to the candidate's search
statistic T when the context is created, and replaced by the word's Cpre
statistic at every word end that passes rule 4. A word that fails rule 4
leaves it unchanged, so one missed word does not decide the near-far check
below and the N_MD tolerance is kept. Once a word has passed, the level
equals the report's Cpre level. Whenever the level is set, the context forms
its near-far value ``(NEARFAR * level) >> 12`` with the carrier's NEARFAR and
keeps it beside the SIDELOBE-scaled value. NEARFAR changes only at a commit,
which restarts the carrier, so every context of a carrier is scaled with the
same NEARFAR.

After the convergence check, a context X that is still live runs the
near-far check against every other live context Y of its carrier, of any
signature, whose position is within 192 half-chips of its own (circular
distance modulo 2*N_W, at most 192). A Y that is still in its first word
takes part with its search statistic as its level.

* X ends as a reject (near-far) if its level is below the near-far value of
  any such Y.
* Each such Y whose level is below the near-far value of X ends as a reject
  (near-far).

Several contexts can end at one word end. A context that the convergence
check ends keeps the reason duplicate, and a context that it ends at its own
word end runs no near-far check. A near-far reject is counted in REJECTS,
places no tombstone and gives no report, and a word of the context that is
still in flight is discarded, like one of a duplicate. Two word ends of one
carrier can be taken in either order, as for the convergence check, so the
near-far check between them can also go either way. With NEARFAR = 0 no
context ends near-far.

A word end that would end X in PTI (rule 1) or MDP (rule 3) first compares X
with the same contexts Y, with X's level as it stands before that word, since
an ending word does not change it. If X's level is below the near-far value of
any such Y, X ends as a reject (near-far) instead, with no report and no
tombstone. This comparison ends no Y. It keeps a sidelobe context of a strong
terminal's first job from ending in PTI or MDP at a word end taken before the
strong context has completed a word.

Every live context has a weight, 1 for a context of a single carrier and 2
for a context of a pair (see "Paired carriers"), fixed when it is created. A
candidate has the weight of the context that it would create. The live
weight, the sum of the weights of the live contexts, never exceeds 64, so
verification never has more than 64 blocks to run every 16 chips. A candidate
fits when the live weight plus its own weight is at most 64. Without pairs
the live weight is the number of live contexts, and a candidate fits exactly
when some context is not live.

A context is displaceable once it has completed a verification word and has
PW = 1 and MD >= 1, that is, it has missed a word and has never passed one.
A candidate that does not fit displaces displaceable contexts,
lowest-numbered first, until it fits. The weight it lacks is one or two, so
it displaces one context or two, and a paired candidate can displace two
single contexts. The contexts are chosen together from one view of the displaceable
set. Each ends as a reject (displaced), counted in the REJECTS of its own
carrier. The candidate then waits until the lowest-numbered context that it
displaced can be reused (see the reuse rule below) and takes the
lowest-numbered context that can be reused at that time. That context is the
lowest-numbered one that is not live, except while a context that has ended
has not yet been freed for reuse, for single and paired candidates alike. When
the displaceable contexts together weigh too little for the candidate to fit,
none of them is displaced, and the candidate is dropped and counted. A
context that is still in its first word, or has passed a word, is never
displaced, because it may hold a real preamble that the search cannot find
again. The word-end rules of a context take effect before a displacement that
would select it, so a context whose word end is being decided is not
displaceable until the decision is made.

Candidates are allocated one at a time in release order. A context that has
ended counts as free here, although its number is reused only as described
below, so a candidate that meets such a context waits for it instead of
displacing another, and the next candidate sees that context as taken. A
waiting candidate whose carrier restarts is dropped and counted.

A context also ends as a reject when its timeout expires (``(R+1) * N_W``
chip periods of clock cycles, less 64 cycles, after its creation), when its
carrier is reconfigured or the gateway code is written (reconfigured), and
when its carrier is disabled (disabled). A restart in the cycle in which a
word end would end a context in PTI or MDP ends it as a reject instead.
Rejects produce no report and leave no tombstone. With the missed, running,
duplicate, near-far and displaced rejects above, a reject has one of eight
reasons, and REJECTS counts them all.

A PTI or MDP ending leaves a tombstone at the context's position that expires
when the carrier's chip count passes ``end + 2*N_W``, where end is the chip
count at the ending. A tombstone that suppresses a candidate is renewed to
``min(now + 2*N_W, created + (R+1)*N_W)`` (if that is later than its current
expiry), where created is the chip count at the context's creation. The
controller holds 64 tombstones. A new tombstone takes the lowest-numbered
free entry (never used, expired or cleared) when there is one, and replaces the entry placed
earliest only when all 64 hold unexpired tombstones. A restart of a carrier
clears its tombstones, because its chip count starts again from zero.

Verification runs in blocks of 16 chips. With n0 the block's first chip,
c0 = ``n0 + floor((h-1)/2)`` is the first chip that the block reads and
c1 = ``n0 + 16 + floor(h/2)`` the last, which holds the second sample of the
late pair of the block's last chip. A block is ready when ``c1 < W``, where W
is the carrier's chip count. c1 is c0 + 16 for an odd h and c0 + 17 for an
even h, so a block reads at most three ring words. It is dropped, without being processed, when its ring
word has been reopened by a later lap: at dispatch when
``W - (c0 & ~15) > ring - 16``, and at the fetch when
``W > (c0 & ~15) + ring``, with ring the carrier's ring length in chips. A
dropped block adds nothing to its sums and counts one dropped hypothesis, and
the word's statistics are still delivered.

A restart discards the blocks of the carrier's contexts, and a discarded block
counts nothing. The carrier's chip count starts again from zero in the cycle
after the restart, and its contexts end one a cycle after that, so a lane can
still take a block of such a context in between. That block is discarded
(processed as a dropped block, with no count) when the context's carrier has
restarted since the context was created, or restarts in the cycle the block is
dispatched. Its first chip lies ahead of the new W, so the dispatch check
would otherwise drop and count it.

A lane that falls free takes one block. Contexts with exactly one ready
block are served first, in round-robin order of context number, from the
context after the one last served this way (context 0 after reset), wrapping
from 63 to 0. Only when none waits does the lane go to a context with more
ready blocks, the one whose oldest ready block has waited longest. The
dispatcher sees a block as ready up to 70 cycles after it is. A context with
one ready block is therefore dispatched before any other such context is
served twice. With 64 contexts the 63 others take at most eight turns of the
8 lanes, so it waits at most ``70 + 8 * C`` cycles, where C is the longest
block (1,262 cycles with the C of 149 below).

A context number is reused only after every lane block of the context has
retired and, for PTI and MDP, after the estimator has taken its ending. Lane
results that arrive for a context that has ended are discarded.

Verification worst case
~~~~~~~~~~~~~~~~~~~~~~~

A block runs 48 cycles on its lane, the 16 chips at three offsets with the
word and CUW codes on two accumulators, and was sized at 72 lane cycles with
its fetch, context load and store. The lane cycles measured per block are:

.. list-table::
   :header-rows: 1
   :widths: 40 36 12 12

   * - Make target
     - Load
     - Mean
     - Longest
   * - ``make run-verify_full64``
     - 64 contexts on 16 carriers, a chip every 40 cycles
     - 59.6
     - 74
   * - ``make run-verify_full64_seed2``
     - the same, second seed
     - 59.6
     - 77
   * - ``make run-verify_modes``
     - nine carriers, ring writes about every other cycle
     - 72.2
     - 104
   * - ``make run-verify_rr_together``
     - 20 contexts of one carrier, a chip every 21 cycles
     - 66.5
     - 149
   * - ``make run-verify_rr_zero``
     - the same, a chip every 41 cycles
     - 66.3
     - 148

The blocks past 120 cycles are those of contexts whose segments end in the same
block. They spend about 80 cycles in the lane's finish state, where each
segment end queues for the one segment-end stage. At the envelope (CAPACITY
332, 83 cycles a chip at 5.12 Mcps), 64 contexts make 64 blocks every 16 chips
(1,328 cycles), and 8 lanes serve 64 blocks of 149 cycles in 1,192 cycles, so
the lanes keep up even if every block costs the most measured.

A block is ready once ``W >= n0 + 17 + floor(h/2)``, and ``c0 & ~15 >= n0 -
16``. A block dispatched D chips after it became ready therefore has ``W -
(c0 & ~15) <= D + 128``, and it can be dropped only when ``D > 2 * N_W - 48``.
The block that waits longest is the first block of word 1 of a context
created late. Its search job has its samples in 96 chips after that block
starts and completes, or loses its remaining passes, by its deadline one word
period later. A pass under way at the deadline ends within ``N_W + 25``
cycles, and the candidates reach the controller within the peak manager's
release limit of N_W cycles, ``2 * N_W + 25`` cycles in all, which is δ chips
at T cycles a chip. A context is therefore created at most ``N_W + 96 + δ``
chips after the first chip of its word 1 (1,145 chips at N_W 1024 and 4,291 at
N_W 4096, both at 5.12 Mcps), and its first block has then waited at most
``N_W + 79 + δ`` chips. Oldest-first dispatch
then serves it within one block period of 16 chips, because 8 lanes serve 64
blocks within that period, and every later block of the context is 16 chips
younger. The margin left on the ring is ``(2 * N_W - 48) - (N_W + 95 + δ) =
N_W - 143 - δ`` chips:

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - N_W
     - 5.12 Mcps (δ)
     - margin
     - 2.56 Mcps (δ)
     - margin
     - 1.28 Mcps (δ)
     - margin
   * - 1024
     - 25
     - 856
     - 13
     - 868
     - 7
     - 874
   * - 2048
     - 50
     - 1,855
     - 25
     - 1,880
     - 13
     - 1,892
   * - 4096
     - 99
     - 3,854
     - 50
     - 3,903
     - 25
     - 3,928

The margin is positive at every N_W and chip rate, so no block of an admitted
configuration is dropped at CAPACITY 332. It is 71,048 cycles at N_W 1024 and
5.12 Mcps, against the longest wait of a ready block measured with 64
contexts, 4,281 cycles in ``make run-verify_full64`` and 4,247 in ``make
run-verify_full64_seed2`` (contexts created 100 to 121 chips late), and the
bound of 1,262 cycles for a context that has caught up. In ``make
run-verify_lastword`` (N_W 4096, eight contexts created 0.8 word late at 83
cycles a chip) the least margin measured at dispatch is 4,988 chips, with
``ring - 16 - (W - (c0 & ~15))``. ``make run-verify_worst_lag`` creates 64
contexts on 16 carriers of N_W 1024 at 5.12 Mcps, where the margin is least,
each 1,145 chips after the first chip of its word 1. No block is dropped. The
longest wait of a ready block is 93,685 cycles (1,128 chips) against the bound
of ``N_W + 95 + δ`` chips (94,952 cycles), and the least margin measured at
dispatch is 975 chips against the 856 of the table. Once every context has
caught up, the longest wait is 69 cycles. A CAPACITY below 332 brings the chips
faster. At 166, the value that the random top-level tests use on even seeds,
T is 41 at 5.12 Mcps, δ doubles, and 64 blocks of 149 cycles no longer fit in
a block period (656 cycles). The mean costs above still fit, so only rounds
of segment ends are late, each by at most 1,192 cycles (30 chips), which the
margin covers.

Estimator
---------

Frequency
~~~~~~~~~

The accumulated on-time DPDI sum (x, y), 36 bits signed, is first
normalized, so that the angle is equally accurate at every magnitude the
accumulator can hold. Both parts are shifted by the same count, which places
the leading one of the larger magnitude at bit 30.

.. code-block:: text

   m = max(|x|, |y|)                 (36-bit unsigned)
   if m == 0:            freq = 0, and the CORDIC is not used
   elif msb(m) <= 30:    x, y = x << (30 - msb(m)), y << (30 - msb(m))
   else:                 x, y = x >>> (msb(m) - 30), y >>> (msb(m) - 30)

msb(m) is the index of the highest set bit of m, so after the shift
``2^30 <= max(|x|, |y|) <= 2^31``. A left shift is exact. A right shift drops
at most five low bits of parts that are at least 2^31, which moves the angle
by less than 2^-25 rad.

The normalized (x, y) enters a vectoring CORDIC in 36-bit signed arithmetic
with a 17-bit angle φ in units of π/32768.

.. code-block:: text

   if x < 0:
       phi = (y >= 0) ? 32768 : -32768
       x, y = -x, -y
   else:
       phi = 0
   for i in 0..15:
       if y >= 0:  x, y, phi = x + (y >>> i), y - (x >>> i), phi + ATAN[i]
       else:       x, y, phi = x - (y >>> i), y + (x >>> i), phi - ATAN[i]
   freq = phi[15:0]

ATAN is 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1,
0. The report's frequency is freq as a signed 16-bit fraction of
1/(2*M*Tc), so 32767 is just below +1/(2*M*Tc). An offset near ±1/(2*M*Tc)
gives a value near ±32768, and the two ends wrap into each other.

Timing
~~~~~~

With the accumulated magnitudes E, O and L (unsigned 32-bit):

.. code-block:: text

   num = L - E                       (signed)
   den = 2*O + max(E, L) - 3*min(E, L)   (signed)
   if den <= 0: delta = 0
   else:        delta = sign(num) * min(32, floor(32 * 3*|num| / den))
   timing = h*64 + delta             (signed 16-bit)

timing is in units of 1/64 half-chip from the start of slot k, and it names
the leading edge of the preamble's first chip. The rule follows from the peak
shape of chip-matched correlation. Let a preamble's first chip start at
half-chip p + f, with 0 <= f <= 1/2, and let the samples interpolate linearly
between half-chip instants. The pair amplitudes at h = p - 1, p and p + 1 are
then (1-f)/2, 1 - f/2 and (1+f)/2, so the statistics, which scale with the
square of the amplitude, give ``L - E = f`` and
``2*O + L - 3*E = 3/2`` in units of the full-chip statistic, and
``96*(L - E) / den = 64*f``. At f = 0 the preamble gives its largest statistic
at h = p and a quarter of it at p - 1 and p + 1. For f past 1/2 the largest
statistic moves to p + 1, E and L change roles, and delta is negative.

Report
~~~~~~

Each report is 32 bytes, eight 32-bit words in little-endian order. Word 0 is
at the lowest address and in bits [31:0] of the first write beat.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - Sequence number, counting every assembled report from reset
   * - 0
     - [19:16], [23:20]
     - Carrier, signature
   * - 0
     - [25:24]
     - Ending, 1 for PTI and 2 for MDP
   * - 0
     - [26]
     - Pair, 1 for a context of a pair, whose carrier field then holds the
       primary
   * - 1
     - [15:0], [31:16]
     - Slot k, timing (signed)
   * - 2
     - [15:0]
     - Frequency (signed)
   * - 2
     - [20:16], [25:21], [27:26]
     - PW, MD, M code (0 for 128, 1 for 256, 2 for 512)
   * - 3
     - [31:0]
     - Cpre level
   * - 4
     - [31:0]
     - CUW level
   * - 5
     - [31:0]
     - Noise estimate of the carrier at the ending
   * - 6
     - [12:0]
     - pos, the half-chip position modulo 2*N_W
   * - 7
     - [31:0]
     - Zero

Unlisted bits are zero.

Floating-point mode
-------------------

The reference model also runs the algorithm in floating point for the Monte
Carlo study. That mode takes the channel samples unquantized, computes z, the
DPDI sums and the magnitudes exactly in double precision, and uses the same
thresholds as multiples of the floating-point noise mean. The search
threshold and the near-far check scale by NEARFAR/4096 without rounding. It
is not compared with the RTL.

Operating point
---------------

The block is operated at M = 256, L = 16 (N_W 4096), R = 8 and 5.12 Mcps with
the settings below. Two limits hold at these settings. The false reports stay
at or below 1e-3 a word period and carrier at the 99 % upper confidence
limit, and the false contexts of 16 carriers stay at or below 30 of the 64
contexts at the 99.9th percentile, so that real preambles always find one.
Among the settings that meet both limits, these give the lowest Ec/N0 for
Pmd = 1e-2.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - XI_CPRE
     - 0x50 (5.0)
   * - XI_VER
     - 0x28 (2.5)
   * - XI_CUW
     - 0x50 (5.0)
   * - N_MD
     - 3
   * - EXCLUSION
     - 0x30 (3.0)
   * - SIDELOBE
     - 0x40 (0.25)
   * - NOISE_SHIFT
     - 4
   * - NOISE_FLOOR
     - 1
   * - AGC_TARGET
     - 0x50 (5.0)

Pmd and Pfa are probabilities of the whole procedure. A preamble is missed
when no PTI or MDP report carries its signature, a position within two
half-chips of its first chip and a search slot inside the preamble. Pfa counts
the PTI and MDP reports per word period of noise alone on one carrier. The
terminal's timing has a random half-chip fraction, and its frequency offset
is drawn within ±3 kHz. Ec is the chip energy and N0 the density of noise
that is white over the two-sample-a-chip bandwidth.

.. list-table:: Acquisition at the operating point (make mc)
   :header-rows: 1

   * - Figure
     - Result
   * - Ec/N0 for Pmd = 1e-2, fixed point
     - -21.75 dB
   * - Ec/N0 for Pmd = 1e-2, floating point
     - -21.80 dB
   * - Fixed-point loss at Pmd = 1e-2
     - 0.05 dB
   * - Pmd at Ec/N0 = -21 dB, fixed point
     - 5e-4 (1 miss in 2,000 trials)
   * - Pfa (false reports per word period and carrier)
     - none in 12,000 word periods, below 4.4e-4 at 99 % confidence
   * - False candidates per word period and carrier
     - 0.058
   * - Live false contexts at 16 carriers, mean and 99.9th percentile
     - 3.9 and 11 of 64
   * - Context word periods held by one preamble at Ec/N0 = -21 dB
     - 7.9

The 53 contexts that remain at the 99.9th percentile carry almost seven new
preambles a word period across the 16 carriers.

The study runs 2,000 preamble trials at each of 11 levels from -23.5 to
-18.5 dB and 12,000 word periods of noise alone, with controller rule 2 as
specified above. Its figures equal those measured before rule 2 existed.
Rule 2 was first specified with Th_ver, and ``make mc`` then gave -20.59 dB
fixed point, -20.67 dB floating point and a Pmd of 1.6e-2 at -21 dB (32
misses in 2,000 trials), about 1.2 dB worse. A weak preamble whose CUW fails
rule 1 reaches word R on its unique word, and the Cpre statistic of that word
is the largest of three statistics on noise. One statistic on noise exceeds
2.5 times the noise estimate with probability 2.0e-2 but 5.0 times with
probability 1.9e-5, so with Th_ver such a preamble often ended as a running
reject with no report. For that reason rule 2 compares with Th_Cpre.

Every study below was run with the controller rules as specified above.

Recommended configurations
~~~~~~~~~~~~~~~~~~~~~~~~~~

The operating point covers L 16 and R 8. For other carriers you set N_MD by
R and the thresholds by L from the tables below, and NEARFAR by N_W, M and
chip rate from the table under "Strong preambles". Each value keeps the false
reports on noise alone at or below 1e-3 a word period and carrier at the 99 %
upper confidence limit. N_MD was measured with the operating point's
thresholds on N_W 4096 and M 256, and the thresholds at R 8 with N_MD 3, so
other pairs of L and R have not been measured. Every figure of this section
comes from a run with controller rule 2 comparing the Cpre statistic of word
R with Th_Cpre, unless it says otherwise.

A false context ends in MDP or PTI only when it passes at least R - 1 - N_MD
of words 1 to R - 1, and a noise word passes Th_ver at XI_VER 2.5 with a
probability of a few per cent. The recommended N_MD therefore needs three
passed words at R 4 to 7, four at R 8 to 13 and five at R 14 to 16. Each
trial of the study covers R + 1 word periods of one carrier on noise alone, so
the recommended value runs for about 13,500 word periods and one more N_MD
for about 4,500 (20,000 at R 4).

.. list-table:: Recommended N_MD of each R at L 16 (make mc-noise-nmd)
   :header-rows: 1

   * - R
     - N_MD
     - False reports on noise alone
     - 99 % upper limit
     - One more N_MD
     - Its false reports
     - Its 99 % upper limit
   * - 4
     - 0
     - none in 2,700 trials
     - 3.9e-4
     - 1
     - 12 in 4,000 trials
     - 1.2e-3
   * - 5
     - 1
     - none in 2,250 trials
     - 3.9e-4
     - 2
     - 5 in 750 trials
     - 3.1e-3
   * - 6
     - 2
     - none in 1,929 trials
     - 3.9e-4
     - 3
     - 11 in 643 trials
     - 5.0e-3
   * - 7
     - 3
     - none in 1,688 trials
     - 3.9e-4
     - 4
     - 12 in 563 trials
     - 5.3e-3
   * - 8
     - 3
     - none in 1,500 trials
     - 3.9e-4
     - 4
     - none in 500 trials
     - 1.2e-3
   * - 9
     - 4
     - none in 1,350 trials
     - 3.9e-4
     - 5
     - 1 in 450 trials
     - 1.6e-3
   * - 10
     - 5
     - none in 1,228 trials
     - 3.9e-4
     - 6
     - 3 in 410 trials
     - 2.4e-3
   * - 11
     - 6
     - none in 1,125 trials
     - 3.9e-4
     - 7
     - 5 in 375 trials
     - 3.1e-3
   * - 12
     - 7
     - none in 1,039 trials
     - 3.9e-4
     - 8
     - 6 in 347 trials
     - 3.4e-3
   * - 13
     - 8
     - none in 965 trials
     - 3.9e-4
     - 9
     - 7 in 322 trials
     - 3.7e-3
   * - 14
     - 8
     - none in 900 trials
     - 3.9e-4
     - 9
     - 2 in 300 trials
     - 2.0e-3
   * - 15
     - 9
     - none in 844 trials
     - 3.9e-4
     - 10
     - 2 in 282 trials
     - 2.0e-3
   * - 16
     - 10
     - none in 795 trials
     - 3.9e-4
     - 11
     - 3 in 265 trials
     - 2.4e-3

A configuration with a higher N_MD needs fewer passed words. R 5 with N_MD 3
needs one and gives 1.1e-2 false reports a word period on noise alone
(``make mc-same-sig-context``), and it is listed in doc/known_issues.rst.

The statistic of a word with fewer segments spreads further about its mean on
noise, so a lower L needs higher thresholds. A carrier of L 32 (N_W 4096, M
128) takes those of L 16.

.. list-table:: Recommended thresholds of each L
   :header-rows: 1

   * - L
     - XI_CPRE
     - XI_VER
     - XI_CUW
   * - 32 and 16
     - 0x50 (5.0)
     - 0x28 (2.5)
     - 0x50 (5.0)
   * - 8
     - 0x60 (6.0)
     - 0x28 (2.5)
     - 0x60 (6.0)
   * - 4
     - 0x70 (7.0)
     - 0x40 (4.0)
     - 0x70 (7.0)
   * - 2
     - 0x80 (8.0)
     - 0x40 (4.0)
     - 0x90 (9.0)

Each combination of N_W and M was run at R 8 and N_MD 3, at 5.12 Mcps with
its recommended NEARFAR, for 1,500 trials of nine word periods (13,500 word
periods) unless the table says otherwise.

.. list-table:: False reports on noise alone with the recommended thresholds, R 8, N_MD 3
   :header-rows: 1

   * - L
     - N_W, M
     - False reports
     - 99 % upper limit
     - Make target
   * - 32
     - 4096, 128
     - none
     - 3.9e-4
     - ``make mc-noise-thresholds``
   * - 16
     - 4096, 256
     - none
     - 3.9e-4
     - ``make mc-noise-nmd``
   * - 16
     - 2048, 128
     - none
     - 3.9e-4
     - ``make mc-noise-thresholds``
   * - 8
     - 4096, 512
     - none
     - 3.9e-4
     - ``make mc-strong-4096-512-l8``
   * - 8
     - 2048, 256
     - none
     - 3.9e-4
     - ``make mc-noise-thresholds``
   * - 8
     - 1024, 128
     - 1 (PTI)
     - 5.5e-4
     - ``make mc-noise-thresholds``
   * - 4
     - 2048, 512
     - 3 (PTI)
     - 8.1e-4
     - ``make mc-noise-thresholds``
   * - 4
     - 1024, 256
     - 1 (PTI)
     - 5.5e-4
     - ``make mc-noise-thresholds``
   * - 2
     - 1024, 512
     - none
     - 3.9e-4
     - ``make mc-noise-thresholds``

The L 4 and L 2 thresholds were chosen from short runs on N_W 1024, on noise
alone and with one terminal, that no make target repeats and that were made
with the earlier Th_ver form of rule 2. In those runs an
XI_CPRE or XI_CUW 0.5 lower gave more false PTI reports, and an XI_VER of
0x50 gave more misses. The miss rate of one terminal with these thresholds
(600 trials a level, offsets within ±3 kHz) is below, with the L 8 rate of
``make mc-strong-4096-512-l8`` for comparison.

.. list-table:: Miss rate of one terminal with the recommended thresholds, R 8, N_MD 3
   :header-rows: 1

   * - L
     - N_W, M
     - Pmd by Ec/N0
     - Make target
   * - 8
     - 4096, 512
     - 9.3e-2 at -23 dB, 3.3e-3 at -21 dB
     - ``make mc-strong-4096-512-l8``
   * - 4
     - 2048, 512
     - 0.18 at -21 dB, 3.5e-2 at -20 dB, 1.7e-3 at -19 dB
     - ``make mc-noise-thresholds``
   * - 4
     - 1024, 256
     - 8.5e-2 at -18 dB, 8.3e-3 at -17 dB, none at -16 dB
     - ``make mc-noise-thresholds``
   * - 2
     - 1024, 512
     - 0.20 at -19 dB, 6.2e-2 at -18 dB, 3.3e-3 at -17 dB, none at -16 dB
     - ``make mc-noise-thresholds``

The same runs gave up to two false reports in 600 trials a level on N_W
2048 and M 512 and on N_W 1024 and M 256 (99 % upper limit 1.7e-3 a word
period), each a PTI, and none on N_W 1024 and M 512.

Strong preambles
----------------

A preamble's own code gives it statistics at other hypotheses and signatures,
in the search and in verification. These sidelobes are partial correlations
of the repeated word, so they are the same in every word. Once a terminal is
strong enough they pass Th_Cpre and Th_ver like preambles of their own, and
without the near-far rules they become contexts that end in MDP or PTI as
false reports and take contexts that real candidates need. Their level
relative to the peak depends on N_W and M, and it rises beyond a frequency
offset of ±1/(2·M·Tc), where the peak falls and the sidelobes do not.

You set NEARFAR for each carrier to keep these sidelobes out.

* The search threshold keeps the sidelobes of a preamble that the carrier
  already holds, through Tprev or the level of its context, from becoming
  candidates. A strong terminal's sidelobes therefore become candidates only
  in the job in which the terminal is first found.
* The near-far check ends the sidelobe contexts of that first job, and any
  context created before the strong terminal arrived near it, by their first
  word end after the strong context exists. A sidelobe context whose word end
  comes first, and would end it in PTI or MDP, is compared with the strong
  context's search statistic and ends near-far instead.
* The CUW rule (controller rule 1) stops an ordinary word of a strong
  preamble from passing as its CUW, which happens with two-segment words
  (N_W 1024, M 512). It does not depend on NEARFAR.

The rules have a cost. A preamble whose statistic is below NEARFAR/4096 of
that of a live context within 192 half-chips on the same carrier is not
acquired while the strong one lasts. Its candidate falls below Th_search, or
its context ends near-far. The search threshold applies to the whole window,
so a preamble below NEARFAR/4096 of the carrier's strongest live context or
of its previous job's largest statistic is not found anywhere in the window.
As a level difference this is 10·log10(4096/NEARFAR) dB of the statistic
(19 dB at NEARFAR 51).

The rules also have a limit. A strong terminal whose peak lies entirely
outside the window gets no context, so it sets no Lmax, and its Tjob is only
that of its sidelobes inside the window. Those sidelobes are not suppressed
and can become contexts and reports, as with NEARFAR = 0. A terminal whose
peak is at hypothesis 192, one past the window, still gets a context at
hypothesis 191, but on a quarter of its peak or less, so some of its
sidelobes stay above NEARFAR/4096 of that context's level. Such a terminal is
also outside the protection of the rules (see doc/known_issues.rst for the
measured rates).

The recommended NEARFAR of each combination is twice the largest sidelobe
ratio of the model's noise-free profile, in units of 2^-12 and rounded up. The
ratio is the worst over frequency offsets of 0 to 3 kHz, timing fractions of
0 to 0.75 of a chip, the 16 signatures and the words of the preamble, within
192 half-chips of the peak (``make mc-sidelobes``). With M 512 at 1.28 Mcps the
peak falls by about 30 dB at 2.5 kHz, the first null of the segment sum, and
lies below its own sidelobes, so no value of the field protects these
combinations. They are marked unprotected, and such a terminal is not
acquired either.

.. list-table:: Recommended NEARFAR (make mc-sidelobes)
   :header-rows: 1

   * - N_W
     - M
     - 1.28 Mcps
     - 2.56 Mcps
     - 5.12 Mcps
   * - 1024
     - 128
     - 225
     - 212
     - 209
   * - 1024
     - 256
     - 542
     - 194
     - 178
   * - 1024
     - 512
     - unprotected
     - 466
     - 204
   * - 2048
     - 128
     - 142
     - 129
     - 127
   * - 2048
     - 256
     - 257
     - 128
     - 128
   * - 2048
     - 512
     - unprotected
     - 272
     - 104
   * - 4096
     - 128
     - 91
     - 81
     - 81
   * - 4096
     - 256
     - 169
     - 73
     - 71
   * - 4096
     - 512
     - unprotected
     - 131
     - 55

The table covers the offsets of the requirements, up to 3 kHz. The frequency
estimator is unambiguous up to ±1/(2·M·Tc), and the random top-level tests
place terminals up to 0.97 of that. At ±1/(2·M·Tc) the peak has fallen by 3.9
dB and the sidelobes have not, so the largest ratio grows towards the end of
the range. There, for six of the nine combinations of N_W and M, the largest
cell is one of the CUW word, compared with the peak of the word before. The
profile on a grid of offsets up to ±1/(2·M·Tc), or up to 3 kHz where that is
wider, in steps of a twentieth of 1/(2·M·Tc), gives the figures below. The
ratio depends on the offset only through f·Tc, so the rows at 2.56 and 1.28
Mcps repeat those at 5.12 Mcps wherever their range allows.

.. list-table:: Largest sidelobe ratio over the estimator's range (make mc-sidelobes-range, make mc-sidelobes-range-other)
   :header-rows: 1

   * - N_W
     - M
     - Mcps
     - 1/(2·M·Tc)
     - Largest ratio
     - At offset
     - Peak loss
     - Twice the ratio, 2^-12
     - Recommended NEARFAR
   * - 4096
     - 256
     - 5.12
     - 10 kHz
     - 1.21 %
     - 10 kHz
     - 3.9 dB
     - 99
     - 71
   * - 4096
     - 256
     - 2.56
     - 5 kHz
     - 1.21 %
     - 5 kHz
     - 3.9 dB
     - 99
     - 73
   * - 4096
     - 256
     - 1.28
     - 2.5 kHz
     - 2.06 %
     - 3 kHz
     - 5.9 dB
     - 169
     - 169
   * - 4096
     - 512
     - 5.12
     - 5 kHz
     - 1.05 %
     - 5 kHz
     - 3.9 dB
     - 87
     - 55
   * - 4096
     - 512
     - 2.56
     - 2.5 kHz
     - 1.59 %
     - 3 kHz
     - 5.9 dB
     - 131
     - 131
   * - 4096
     - 512
     - 1.28
     - 1.25 kHz
     - 1.05 % up to 1.25 kHz
     - 1.25 kHz
     - 3.9 dB
     - 87
     - unprotected
   * - 2048
     - 128
     - 5.12
     - 20 kHz
     - 2.68 %
     - 20 kHz
     - 3.9 dB
     - 220
     - 127
   * - 2048
     - 128
     - 2.56
     - 10 kHz
     - 2.68 %
     - 10 kHz
     - 3.9 dB
     - 220
     - 129
   * - 2048
     - 128
     - 1.28
     - 5 kHz
     - 2.68 %
     - 5 kHz
     - 3.9 dB
     - 220
     - 142
   * - 4096
     - 128
     - 5.12
     - 20 kHz
     - 1.65 %
     - 20 kHz
     - 3.9 dB
     - 136
     - 81
   * - 2048
     - 256
     - 5.12
     - 10 kHz
     - 1.84 %
     - 10 kHz
     - 3.9 dB
     - 151
     - 128
   * - 2048
     - 512
     - 5.12
     - 5 kHz
     - 2.18 %
     - 5 kHz
     - 3.9 dB
     - 179
     - 104
   * - 1024
     - 128
     - 5.12
     - 20 kHz
     - 4.26 %
     - 20 kHz
     - 3.9 dB
     - 349
     - 209
   * - 1024
     - 256
     - 5.12
     - 10 kHz
     - 4.07 %
     - 10 kHz
     - 3.9 dB
     - 334
     - 178
   * - 1024
     - 512
     - 5.12
     - 5 kHz
     - 3.31 %
     - 5 kHz
     - 3.9 dB
     - 271
     - 204

In every protected combination of the table the recommended NEARFAR still
lies above the largest ratio, so the sidelobes of one terminal without noise
pass neither near-far rule anywhere in the range. The factor of two that the
recommendation keeps for noise and for other terminals shrinks, though, at
5.12 Mcps to 1.07 for N_W 1024 with M 256, 1.16 for N_W 2048 with M 128 and
M 512, 1.28 for N_W 4096 with M 512 and 1.44 for N_W 4096 with M 256. The
other combinations are profiled at 5.12 Mcps only, which gives the lower chip
rates up to their own ±1/(2·M·Tc).

The thresholds of the operating point are sized for L 16. A carrier of N_W
4096 and M 512 (L 8) sums half as many DPDI terms, so its noise statistic
spreads further about its mean. At the operating point's thresholds it gives
6 false reports in 300 trials of nine word periods on noise alone (99 %
upper limit 5.7e-3 a word period), and 8 to 19 in 600 trials near one
terminal at -21 and -6 dB (``make mc-strong-4096-512``). You therefore set
an L 8 carrier's thresholds from the recommended configurations above,
together with its NEARFAR from the table above. N_MD, EXCLUSION and the
other fields stay at the operating point.

With these thresholds the study of one terminal (R 8, offsets within ±3 kHz,
and within ±1.25 kHz at 1.28 Mcps, 600 trials a level) gives the figures
below. A trial covers nine word periods, so 600 trials without a false report
bound the rate at 9.8e-4 a word period (99 %), and a single false report
raises that bound to 1.4e-3.

.. list-table:: N_W 4096, M 512 with the L 8 thresholds (make mc-strong-4096-512-l8)
   :header-rows: 1

   * - Figure
     - 5.12 Mcps
     - 2.56 Mcps
     - 1.28 Mcps
   * - False reports on noise alone
     - none in 1,500 trials (below 3.9e-4 a word period)
     - not run
     - not run
   * - False reports near one terminal at -21, -6, -1 and 0 dB
     - none (below 9.8e-4)
     - none (below 9.8e-4)
     - one MDP at -6 dB (bound 1.4e-3), none at the other levels
   * - Pmd at -21 dB
     - 3.3e-3 (2 in 600)
     - 0.15 (91 in 600)
     - 4.8e-2 (29 in 600)
   * - Pmd at -23 dB
     - 9.3e-2 (56 in 600)
     - not run
     - not run
   * - Live false contexts, mean over the jobs
     - 0.18 to 0.38
     - 0.12 to 0.21
     - 0.14 to 0.30

Beyond ±1/(2·M·Tc), 2.5 kHz at 2.56 Mcps, the peak of an M 512 carrier falls,
which sets its Pmd at 2.56 Mcps with offsets up to 3 kHz.
The figures are the same as before rule 2 existed.

Several strong terminals near one cell
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The recommended NEARFAR is twice the largest sidelobe of one terminal. When
several strong terminals lie in one window, their sidelobes at a cell add as
complex amplitudes, and with different frequency offsets the sum changes from
word to word. ``make mc-same-sig-case`` replays carrier 8 of ``make
run-top_random_2 TOP_SEED=13`` (N_W 2048, M 128, R 5, N_MD 3, NEARFAR 127,
5.12 Mcps) in the model with the samples of that test, and gives the same false
MDP as the block. Four terminals lie within 192 half-chips of its cell
(signature 2, h 176 of slot 6): two of signature 9 at 0 dB and 14.7 and -6.2
kHz, 31 chips apart, one of signature 15 at 0 dB and -18.2 kHz, and one of
signature 12 at -7 dB. The table gives the noise-free floating-point Cpre
statistic of the cell in each word as a share of the largest own statistic of
the terminals, each taken alone. NEARFAR 127 is 3.10 %.

.. list-table:: Noise-free statistic of the false cell (make mc-same-sig-case)
   :header-rows: 1

   * - Terminals
     - Slot 4
     - Slot 5
     - Slot 6
     - Slot 7
     - Slot 8
   * - All four
     - 1.56 %
     - 0.77 %
     - 2.05 %
     - 2.59 %
     - 0.81 %
   * - All four at 0 Hz
     - 0.87 %
     - 0.87 %
     - 0.86 %
     - 0.97 %
     - 0.88 %
   * - The two of signature 9
     - 1.16 %
     - 0.38 %
     - 1.13 %
     - 0.72 %
     - 0.20 %
   * - Largest single terminal (signature 15)
     - 0.54 %
     - 0.54 %
     - 0.54 %
     - 0.60 %
     - 0.29 %

With noise the cell's search statistic in slot 6 was 91,685, 3.67 % of Tjob.
It passed Th_Cpre (90,835) by 0.9 %, and the search threshold was Th_Cpre
because the NEARFAR value of the reference (77,527) lay below it. The
context's first word passed Th_ver with 109,892, which is 4.95 % of the level
of the strongest live context (2,221,307) and above every near-far value, so
the near-far check kept it. Its four later words missed Th_ver, and a missed
word leaves the level unchanged. The strong contexts ended in PTI before its
third word, and at R 5 and N_MD 3 one passed word among words 1 to 4 is
enough for an MDP ending at word 5 (PW 2, MD 3). In the same run the report
goes away without noise, without either terminal of signature 9, without the
terminal of signature 15, or with every offset at 0 Hz. It stays without the
terminal of signature 12. The two terminals of signature 9 alone give no false
report. Without noise the carrier's first noise estimate is 811, and two
other false reports appear in slot 1.

``make mc-same-sig-pair`` and ``make mc-same-sig-context`` measure the rate
on the same carrier settings with the block model. A trial streams 13 word
periods, the terminals start in slot 3 with their CUW, levels are drawn from
-3 to 0 dB and offsets within ±3 kHz, and the contexts created in slots 1 to
7 end inside the trial, so a trial counts seven word periods. A report is a
terminal's own by the rule of Pmd, and every other PTI or MDP report is false.

.. list-table:: False reports at N_W 2048, M 128, R 5 (make mc-same-sig-pair, make mc-same-sig-context)
   :header-rows: 1

   * - Run
     - N_MD
     - False reports
     - Per word period
     - 99 % upper limit
   * - Two terminals of one signature 10 to 60 chips apart
     - 3
     - 40 in 2,400 trials (39 MDP with PW 2 and MD 3)
     - 2.4e-3
     - 3.5e-3
   * - The same with offsets within ±18 kHz
     - 3
     - 94 in 1,200 trials (87 MDP with PW 2 and MD 3, 7 PTI)
     - 1.1e-2
     - 1.4e-2
   * - The same within ±3 kHz and a third terminal of another signature
     - 3
     - 77 in 1,200 trials (68 MDP with PW 2 and MD 3, 6 PTI)
     - 9.2e-3
     - 1.2e-2
   * - Noise alone
     - 3
     - 94 in 1,200 trials (83 MDP with PW 2 and MD 3)
     - 1.1e-2
     - 1.4e-2
   * - Noise alone
     - 2
     - 11 in 1,200 trials
     - 1.3e-3
     - 2.7e-3
   * - Noise alone
     - 1
     - 1 in 1,200 trials
     - 1.2e-4
     - 8.8e-4
   * - One terminal at -19 to -16 dB
     - 3
     - 89 in 1,000 trials
     - 1.3e-2
     - 1.7e-2

The false reports of the pairs are not made by the pairs alone. At R 5 and
N_MD 3 the carrier gives ten times the limit of 1e-3 on noise alone, because
an MDP ending needs only one word above Th_ver among words 1 to 4. A live
strong context ends such contexts near-far while it lasts, so the pairs give
fewer false reports than noise alone. Half of theirs (20 of 40) come from the
job of the preamble's last word, whose contexts outlive the strong ones. With
offsets up to ±18 kHz, close to those of the random top-level tests, the sidelobe sums
grow and the pairs give as many false reports as noise alone. The
limit of 1e-3 is stated for the operating point's R 8, where an MDP ending
needs at least four passed words. At R 5 it was met with N_MD 1 (three passed
words) and missed with N_MD 2 and 3. The lower N_MD costs misses of a weak
terminal. Every row comes from a run with rule 2 on Th_Cpre. With rule 2 on
Th_ver the misses below were 11 and 23 in 1,000.

.. list-table:: One terminal at -19 to -16 dB, R 5 (make mc-same-sig-context)
   :header-rows: 1

   * - N_MD
     - Missed
   * - 3
     - 1 in 1,000
   * - 1
     - 14 in 1,000

Several strong terminals on one carrier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay above is one case at R 5. The rate at the operating point's R 8 and
thresholds comes from ``make mc-strong-multi``. It places two or three
terminals on distinct signatures at levels drawn from -6 to 0 dB, at offsets
drawn over ±1/(2·M·Tc), with their first chips anywhere in the window and
their first words in slots 0 to 2, together with a terminal at -21 dB on
another signature. Each trial runs in fixed point with noise and again in
floating point without noise. The run without noise keeps the AGC gain of the
run with noise and the noise estimate of noise alone, so a false report that
it does not give is one that noise has lifted past the near-far rules. ``make
mc-strong-multi-long`` repeats the runs with noise on 1,600 trials, the first
400 of which are those of ``make mc-strong-multi``. A trial covers 11 word
periods, so 1,600 trials without a false report would bound the rate at 3.0e-4
a word period (99 %). The figures of this section come from runs with
controller rule 2 comparing with Th_Cpre.

.. list-table:: False reports near several strong terminals, 5.12 Mcps (make mc-strong-multi-long, make mc-strong-multi)
   :header-rows: 1

   * - N_W, M
     - Terminals
     - NEARFAR
     - False reports in 1,600 trials
     - A word period, mean and 99 % upper limit
     - Without noise, 400 trials
     - Pmd at -21 dB
     - Live false contexts, mean over the jobs
   * - 4096, 256
     - 2
     - 71
     - 3
     - 1.7e-4, 6.2e-4
     - 0
     - 0.85
     - 0.70
   * - 4096, 256
     - 2
     - 99
     - 1
     - 5.7e-5, 4.2e-4
     - 0
     - 0.93
     - 0.29
   * - 4096, 256
     - 2
     - 142
     - 0
     - 0, 3.0e-4
     - 0
     - 0.98
     - 0.13
   * - 4096, 256
     - 2
     - 0
     - 405
     - 2.3e-2, 2.7e-2
     - 5
     - 0.34
     - 2.30
   * - 4096, 256
     - 3
     - 71
     - 5
     - 2.8e-4, 8.0e-4
     - 0
     - 0.91
     - 1.03
   * - 4096, 256
     - 3
     - 99
     - 0
     - 0, 3.0e-4
     - 0
     - 0.97
     - 0.37
   * - 4096, 256
     - 3
     - 142
     - 0
     - 0, 3.0e-4
     - 0
     - 0.99
     - 0.15
   * - 4096, 256
     - 3
     - 0
     - 527
     - 3.0e-2, 3.4e-2
     - 3
     - 0.46
     - 3.42
   * - 2048, 128
     - 2
     - 127
     - 11
     - 6.3e-4, 1.3e-3
     - 0
     - 0.98
     - 0.98
   * - 2048, 128
     - 2
     - 220
     - 0
     - 0, 3.0e-4
     - 0
     - 1.00
     - 0.25
   * - 2048, 128
     - 2
     - 254
     - 0
     - 0, 3.0e-4
     - 0
     - 1.00
     - 0.19
   * - 2048, 128
     - 2
     - 0
     - 499
     - 2.8e-2, 3.2e-2
     - 2
     - 0.88
     - 2.73
   * - 2048, 128
     - 3
     - 127
     - 20
     - 1.1e-3, 2.0e-3
     - 0
     - 0.99
     - 1.51
   * - 2048, 128
     - 3
     - 220
     - 4
     - 2.3e-4, 7.1e-4
     - 0
     - 1.00
     - 0.30
   * - 2048, 128
     - 3
     - 254
     - 3
     - 1.7e-4, 6.2e-4
     - 0
     - 1.00
     - 0.22
   * - 2048, 128
     - 3
     - 0
     - 675
     - 3.8e-2, 4.3e-2
     - 6
     - 0.92
     - 4.03

Without noise the near-far rules leave no false report at any NEARFAR above 0.
At NEARFAR 0 the run without noise gives 2 to 6 false reports in 400 trials
where the run with noise gives 109 to 172 (``make mc-strong-multi``). The
sidelobes and cross-correlations of the terminals alone therefore stay below
the near-far values, and it is noise that lifts a few of their cells past the
rules. Of a false report at the recommended NEARFAR, the level without noise
is a median of 0.18 to 0.37 of its level with noise, so noise supplies most of
the false statistic. The false reports that the runs list lie at 1.7 to 6.6 %
of the report level of the strongest terminal, a range that includes the 3.5
to 4.9 % of the two random top-level scenarios in doc/known_issues.rst. Of the
39 such reports at the recommended NEARFAR, 33 end in PTI. Each listed one does
so within its first four words, with a CUW statistic that noise has lifted as
well and with its search statistic still as its level, because no word has
passed. Before the running reject, 1 to 4 false reports in each run were
contexts created at a terminal's signature and position before the terminal
started, which reported the earlier slot. With rule 2 the runs give none
within 2 half-chips of the terminal, though one terminal of ``make
mc-strong-multi-long`` is reported in this way 2.4 half-chips away
(doc/known_issues.rst).

At the recommended NEARFAR the rate on N_W 4096 with M 256 stays within 1e-3 a
word period with two and three terminals (99 % upper limits 6.2e-4 and
8.0e-4). On N_W 2048 with M 128 the upper limit is 1.3e-3 with two terminals,
and with three the mean is 1.1e-3. With offsets within ±3 kHz, the range over
which the recommended values are measured, three terminals give 1.1e-4 and
4.0e-4 a word period on the two carriers, with upper limits of 5.3e-4 and
9.7e-4 (``make mc-strong-multi-3k``).
Twice the largest sidelobe ratio over the whole offset range, 99 and 220,
brings the upper limits with three terminals to 3.0e-4 and 7.1e-4. The live
false contexts stay below one per strong terminal on average at every NEARFAR
above 0. A few strong terminals are missed at every NEARFAR, 0 included (at
most 3 of 4,800 in ``make mc-strong-multi-long``, doc/known_issues.rst).

The cost of a larger NEARFAR is the level difference beyond which a weaker
preamble is not acquired, 10·log10(4096/NEARFAR). It falls from 17.6 to
16.2 dB on N_W 4096 with M 256 and from 15.1 to 12.7 dB on N_W 2048 with
M 128. A terminal at -21 dB is missed in most trials at every NEARFAR above
0, and on N_W 2048 with M 128 also at NEARFAR 0, so the table shows that cost
only in part. A terminal at -12 dB shows it better (``make mc-strong-multi
MULTI_WEAK=-12``, 400 trials with noise).

.. list-table:: Pmd of a terminal at -12 dB near two or three strong terminals (make mc-strong-multi MULTI_WEAK=-12)
   :header-rows: 1

   * - N_W, M
     - NEARFAR 0
     - Recommended NEARFAR
     - Twice the ratio over the whole range
     - Twice the recommended NEARFAR
   * - 4096, 256
     - 0.033 to 0.035
     - 0.035 to 0.040 (71)
     - 0.043 to 0.053 (99)
     - 0.068 to 0.085 (142)
   * - 2048, 128
     - 0.033 to 0.035
     - 0.078 to 0.080 (127)
     - 0.20 to 0.25 (220)
     - 0.26 to 0.33 (254)

Paired carriers
---------------

Carriers 2k and 2k+1 can be configured as one beam received on two
polarizations, the primary 2k and the secondary 2k+1. The interface
specification gives the PAIR bit, the commit rules and the sample order of a
pair. A terminal's preamble reaches both branches with the same timing and
frequency offset and with independent complex gains. Each branch keeps its
own ring, AGC and chip count, and both count the same chips from their
common restart, so a chip number names the same instant on both. A pair
restarts as a whole and runs with the primary's configuration and slot
timing. Every context of a pair has the primary as its carrier, so its
ownership entry, tombstone, counts, report and part in Lmax all belong to
the primary, and it weighs 2 in the live weight of the controller rules.

The two branches are added non-coherently. Each branch forms its own segment
sums and differential products, which remove its own carrier phase and keep
the common frequency term, and the products of both branches go into one DPDI
sum. No product is ever formed across the two branches. The floating-point
mode adds the two branches in the same way.

Search of a pair
~~~~~~~~~~~~~~~~

A pair's job for slot k runs in pass pairs. Pass pair p is the primary's pass
p followed at once by the secondary's pass p over the same 48 hypotheses (32
at M = 128), each reading the window from its own ring. The job is ready when
both rings hold chip ``S_k + N_W + 95``. The secondary's pass continues the
primary's DPDI sums instead of starting from zero. With P_l and Q_l the aligned
products ``D << (e_l + e_(l-1))`` of the DPDI rule for the primary and the
secondary, each formed from the branch's own m_l and m_(l-1), both parts of
S(h,s) are

.. code-block:: text

   S = 0
   for l = 1 to L-1:  S = sat32(S + P_l)
   for l = 1 to L-1:  S = sat32(S + Q_l)

The secondary's segment 0 leaves S as it is and only stores its mantissas and
exponent as the previous value. The primary's last segment emits nothing, and
the secondary's last segment emits the magnitude approximation of S. A job
therefore gives 3,072 statistics, four signatures a cycle in order of h, as
for a single carrier. The noise estimator and the peak manager take them as
one job of the primary. The secondary's noise estimate, peak state and Tprev
are not used.

A job of a pair can be set aside between pass pairs, never between the two
passes of one pair, because the sums of that pass pair live in the DPDI
state. It counts as one job towards the two jobs that can be in progress. A
pass pair under way at the deadline runs to its end.

A pair's job starts no pass pair later than ``2 * N_W + 306`` cycles before
its deadline. The lead is two passes with the gap of an M change,
``2 * (N_W + 89)`` cycles, and 128 cycles for the sweep of the job table that
finds the job ready. Without it, the secondary's pass of a pass pair started
late by the primary would read ring words that the ingress has already
reopened. The pass pairs that the lead leaves unstarted are dropped and
counted like those that miss the deadline, 48 hypotheses each (32 at M =
128). The admission check does not charge the lead (see Admission of a
pair).

Verification of a pair
~~~~~~~~~~~~~~~~~~~~~~

A context of a pair verifies both branches. A block of a branch reads that
branch's ring, and its readiness and drop checks use that branch's chip count
W. A dropped block of either branch counts its dropped hypothesis on the
primary. Each branch keeps its own six running coherent sums, six previous
segment values, code state inside the segment, and word and block position.
The six DPDI sums (early, on-time and late, for the word and the CUW code)
are shared. Every segment end of a branch from segment 1 on adds its six
products, formed from that branch's own z_l and z_(l-1), to them. The
primary's segment 0 starts the word's sums at zero and stores its previous
values, and the secondary's segment 0 only stores its previous values. A word
ends when both branches have added the products of their last segment, which
with the dispatch order below is the secondary's last segment end. The word
statistics, S_O and every rule of the controller and the estimator are those
of a single carrier applied to the combined sums.

Every add is the 32-bit add of the DPDI rule, but no partial sum of a paired
word can reach the clamp, in whatever order the segment ends of the two
branches arrive. Each part of z_l lies within ±15·M, so the exponent rule
gives e <= log2(M) - 3, ``|m * 2^e| <= 15*M + M/16`` and each part of an
aligned product is at most ``2 * (15*M + M/16)^2``. A paired word adds
2·(L-1) products, so

.. code-block:: text

   |S_re|, |S_im| <= 4 * (L-1) * (15*M + M/16)^2 <= 1,665,298,432 < 2^31 - 1

with the largest value at N_W 4096 and M 512. The sums are therefore the
exact integer sums, and the word statistics do not depend on the order in
which dispatch brings the segment ends. The one saturation left is the clamp
of the magnitude approximation, where hi + 3/8 lo stays below
``1.375 * 1,665,298,432 = 2,289,785,344``, so it does not act either. The same
bound holds for the search sums of a pair, and half of it for every single
carrier, so sat32 never changes a sum of the block.

The segment-end stage takes one segment end at a time, and it writes a
context's DPDI row back before it reads the row for the next segment end.
Back-to-back segment ends of one context, of one branch or of both, are
therefore interlocked and need no forwarding.

The second branch's state lives in a wider context row, not in a separate
row set for pairs. Every row gains the fields below.

.. list-table:: Per-segment state of the second branch
   :header-rows: 1

   * - Field
     - Bits
   * - Six running coherent sums, two 14-bit parts each
     - 168
   * - Six previous segment values, two 8-bit mantissas and a 3-bit exponent
       each
     - 114
   * - Gold A, Gold B and cover state
     - 39
   * - Word and block
     - 13
   * - Total
     - 334

The second branch takes the run-state row from 228 to 448 bits and the
segment-end row from 498 to 612 bits, 21,376 bits over the 64 rows. On the
register-file macros of 64 rows by 64 bits the two memories take 7 and 10
macros instead of 4 and 8, five more, so the block has 75 macros holding
2,368,128 bits against the specification's limit of 2.5 Mbit. The total is
counted from the tiling of each memory by the RAM wrappers, and ``make
synth`` at 20c20f5 maps the same 75 macros. A separate row set would need
only 32 rows, since the weight limit allows 32 paired contexts at most, but at
334 bits it still takes six of the same 64-row macros and adds an allocator
for the rows and a table from context to row. The wider row costs fewer macros, and a
context number still names its row. The search needs no more state, because
the secondary's pass reuses the rows of the primary's.

Dispatch of a pair
~~~~~~~~~~~~~~~~~~

The dispatcher counts ready blocks per branch. A paired context with at most
one ready block on each branch is caught up and is served in the round-robin
class. With two or more ready blocks on either branch it is served in the
oldest-first class, by its oldest ready block. A paired context's blocks are
dispatched in the order of their periods, the primary's block of a period
before the secondary's, so neither branch is ever more than one block ahead
of the other. The lane that finishes a primary block takes the secondary
block of the same period next, without a new pick, when that block is ready.
Otherwise the lane falls free and the context waits for its secondary block.
A context is never on two lanes at once. If the secondary's chips stop, its
blocks never become ready and the context ends by its timeout.

A caught-up block is dispatched before any other caught-up context is served
twice. The other contexts weigh at most 64 - w, with w the waiting context's
weight, and a turn of a paired context holds one lane for two blocks. The 8
lanes, all busy while the block waits, run at most (64 - w)·C lane cycles of
other blocks ahead of it, which takes them less than 8·C cycles. The first
block of a caught-up context, single or paired, therefore
still waits at most ``70 + 8 * C`` cycles, and the secondary block that
follows it on the same lane at most ``70 + 9 * C``, 1,411 cycles with the C of
149. The waits measured with 24 caught-up paired contexts beside 8 late ones
are well inside both bounds:

.. list-table:: Waits of caught-up paired blocks
   :header-rows: 1

   * - Make target
     - Case
     - Picked blocks, longest wait
     - Secondary blocks on the same lane, longest wait
   * - ``make run-verify_pair_lastword``
     - N_W 4096, late contexts created 0.8 word into word 1
     - 150 cycles over 8,567 blocks
     - 215 cycles over 8,568 blocks
   * - ``make run-verify_pair_lag1024``
     - N_W 1024, late contexts created 1,128 chips after the first chip of
       word 1
     - 156 cycles
     - 226 cycles

The running-reject argument of the controller rules holds for pairs. A paired
context's last block is its secondary block of the last period, which is
served, run and taken by the controller within about 1,650 cycles of the
chip that makes it ready. A pass pair costs ``2 * (N_W + 25)`` cycles, so a
statistic at h of a pair leaves the search at least ``(95 - floor(h/2)) * T +
(p + 1) * 2 * (N_W + 25)`` cycles after that chip, with p the pass pair that
holds h and T the cycles a chip. The table gives the least of these leads at
5.12 Mcps (T = 83).

.. list-table:: Lead of the ownership check over a running reject, M 256 or 512
   :header-rows: 1

   * - Context
     - Wait of its last block, with lane and controller
     - Lead at N_W 1024
     - Lead at N_W 4096
   * - Single carrier
     - about 1,500 cycles
     - 4,196 cycles (h 190 and 191)
     - 10,097 cycles (h 46 and 47)
   * - Pair
     - about 1,650 cycles
     - 8,074 cycles (h 46 and 47)
     - 14,218 cycles (h 46 and 47)

The leads grow at lower chip rates and with the six passes of M 128. A single
context's lead is the one it has without pairs, because its wait bound does
not change.

The ring margins of the verification worst case also hold for pairs. The live
weight keeps verification at 64 blocks a block period, and the lagging branch
of a paired context always holds its oldest block. A pair's creation lag is
longer, because a pass pair under way at the deadline takes up to
``2 * (N_W + 25)`` cycles, so δ becomes ``ceil((3 * N_W + 50) / T)`` chips (38,
75 and 149 at 5.12 Mcps for N_W 1024, 2048 and 4096). The margin
``N_W - 143 - δ`` is then at least 843 chips, at N_W 1024 and 5.12 Mcps.
``make run-verify_pair_lag1024`` creates its 8 late paired contexts 1,128
chips after the first chip of their word 1, 30 chips short of the latest lag
``N_W + 96 + δ`` of a pair. No block is dropped, the least margin measured at
dispatch is 991 chips, and the late contexts catch up within 14,969 cycles of
their creation.

Late finds on pairs
~~~~~~~~~~~~~~~~~~~

A pair job can release eight candidates of weight 2. The hard case is eight
paired contexts first found in their last Cpre word, created about 0.8 word
into their verification word 1, which holds the unique word, beside 24 paired
contexts that have caught up, at N_W 4096 and 5.12 Mcps. For single carriers
it is eight such contexts beside 56. In both cases the weight is 64, so the
caught-up and the late contexts bring 64 blocks every block period of
P = 1,328 cycles. With C_e the lane time of a block including the gap to the
lane's next dispatch, the oldest-first class has ``8 - 64 * C_e / P`` lanes
left. Each late branch has a backlog of 0.8 word (205 blocks), and the late
contexts catch up after about

.. code-block:: text

   t = n * 205 * C_e / (8 - 64 * C_e / P)

cycles, where n is the number of late branches, 8 for single carriers and 16
for eight pairs. A paired context on one lane alone would take
``2 * 205 * C_e / (1 - 2 * C_e / P)`` cycles, which is less than t.

.. list-table:: Late finds at N_W 4096 and 5.12 Mcps, 0.2 word (67,994 cycles) before the last chip of the unique word
   :header-rows: 1

   * - Case
     - Catch-up after creation
     - Left before the last chip
     - Source
   * - 8 contexts beside 56
     - 22,049 cycles (265 chips)
     - 45,945 cycles
     - measured, ``make run-verify_lastword``
   * - 8 paired contexts beside 24
     - 45,357 cycles (546 chips)
     - 22,637 cycles
     - measured, ``make run-verify_pair_lastword``

The estimate from t with the C_e of 65 cycles that the single-carrier run
gives was about 44,100 cycles (531 chips) for the pairs, and the measured
catch-up is within 3 % of it. In ``make run-verify_lastword`` the lanes are
busy 57.75 cycles a block on average, and the last word statistics of the
late contexts leave at most 138 cycles after their last sample. In ``make
run-verify_pair_lastword`` the lanes are busy 58.91 cycles a block on average
and 69 at the longest, and the last word statistics of the late paired
contexts leave at most 204 cycles (183 on average) after their last sample.
Once caught up, the late contexts' last blocks are caught-up blocks, so the
reports of late pairs are expected within the 10 µs of the specification,
like those of single carriers. At the top level, ``make
run-top_pair_late_find`` (commit 6596e66) gave a worst report latency of 724
cycles (1.70 µs) over 32 reports in this case.

Admission of a pair
~~~~~~~~~~~~~~~~~~~

Admission charges a pair as two carriers of the primary's configuration and
its blocking as one pass pair. The admission check of the interface
specification takes a pair as one carrier j of the primary's configuration
with Q_j doubled, and the secondary is not counted. With Q_j the pass cost of
a single carrier and ``D_j`` 2 for a pair and 1 for a single carrier, its
terms become

.. code-block:: text

   load   = sum over j of (D_j * P_j * Q_j) << s_j
   job_c  = max over j with W_j > W_c, such that some i has W_i > W_j, of D_j * P_j * Q_j
   pass_c = max over j with W_j > W_c of D_j * Q_j

block and admitted are unchanged. Eight pairs at the envelope give the load of
16 carriers, 263,744 cycles a word period.

The check does not charge the lead of ``2 * N_W + 306`` cycles before its
deadline at which a pair's job stops starting pass pairs (see Search of a
pair). At the reset CAPACITY of 332 the lead is covered by the 5 % of a word
period that the factor 62259/65536 leaves free (``2 * N_W + 306`` cycles
against ``4.15 * N_W`` at 5.12 Mcps). At a lower CAPACITY the 5 % shrinks in
cycles, and no argument shows that an admitted configuration with pairs
loses no pass pair to the lead.

Thresholds for pairs
~~~~~~~~~~~~~~~~~~~~

On noise alone the statistic of a pair is the magnitude of a sum of 2·(L-1)
products from two independent chains of L segment sums, where a single
carrier's is the magnitude of L-1 products from one chain. A threshold that is
a multiple of the noise estimate is passed at a rate set by how far that sum
spreads about its mean. Take each z_l as circular Gaussian. The normalized
fourth moment E|S|^4 / (E|S|^2)^2 of the sum is then

.. code-block:: text

   single carrier of L segments:  2 + 6/(L-1) - 4/(L-1)^2
   pair of L segments:            2 + 3/(L-1) - 2/(L-1)^2

and that of a circular Gaussian is 2. A pair of L segments spreads as a single
carrier of 2L segments does, within 2 % of the excess over 2 for L of 4 and
more (2.191 against 2.189 at L 16), and at L 2 less than a single carrier of
L 4. A pair therefore takes the thresholds that a single carrier of 2L takes.
The argument leaves out quantization, block floating point, the magnitude
approximation and the overlap of neighbouring hypotheses, which act on a pair
as on a single carrier. The pair's noise estimate
is that of the combined statistic, about √2 times the estimate of one branch
alone when the AGC holds both branches at the same noise level. A branch whose
noise is held lower, as by the AGC of a strong terminal, moves the spread
towards that of a single carrier of L segments.

.. list-table:: Recommended thresholds for pairs
   :header-rows: 1

   * - L of the pair
     - XI_CPRE
     - XI_VER
     - XI_CUW
     - Taken from the single-carrier row of L
   * - 32 and 16
     - 0x50 (5.0)
     - 0x28 (2.5)
     - 0x50 (5.0)
     - 32 and 16
   * - 8
     - 0x50 (5.0)
     - 0x28 (2.5)
     - 0x50 (5.0)
     - 32 and 16
   * - 4
     - 0x60 (6.0)
     - 0x28 (2.5)
     - 0x60 (6.0)
     - 8
   * - 2
     - 0x70 (7.0)
     - 0x40 (4.0)
     - 0x70 (7.0)
     - 4

At the operating point (L 16, R 8) a pair therefore keeps the operating
point's thresholds, XI_CPRE 0x50, XI_VER 0x28 and XI_CUW 0x50, with N_MD 3.
There it spreads less than a single carrier, so the same thresholds give it
fewer false candidates and fewer noise words above Th_ver. N_MD by R and the
other fields stay as recommended for single carriers. NEARFAR keeps the value
of the primary's N_W, M and chip rate, because both branches' sidelobes
scale with their own peaks by the same ratio and add in phase with them.
At L 16 ``make mc-pair`` gave no false report on noise alone in 12,000 word
periods of a pair at these thresholds, below 4.4e-4 a word period and pair at
the 99 % upper confidence limit, within 1e-3. The other rows of the table are
derived from the arithmetic and have not been measured.

Reports of a pair
~~~~~~~~~~~~~~~~~

A report of a pair sets the pair flag (word 0, bit 26) and holds the primary
in its carrier field. Its levels and its noise estimate are those of the
combined statistics, and its frequency and fractional timing come from the
combined sums by the rules of a single carrier.
