# Soft engine algorithm notes

The soft engine runs the time-domain modified Berlekamp-Massey algorithm of
Sorger, "A New Reed-Solomon Code Decoding Algorithm Based on Newton's
Interpolation", IEEE Trans. IT 39(2), 1993, sections IV to VI. The model in
`gmd_algo.py` runs it the way bth_newt, bth_gmd and bth_sel will, lane by lane
and step by step, so your testbenches can take starting values, step scripts,
checkpoints and lane values from it and compare them bit for bit.
`test_gmd_algo.py` checks the model against reedsolo and galois.

Run the test from the repository root with the project's Python environment:

```
build/venv/bin/python dv/algo/test_gmd_algo.py
```

It checks 2,400 random words of n 16 to 255 and 600 words of n = 256 by
default and takes three to four minutes on four processes. The
variables `BTH_ALGO_WORDS` and `BTH_ALGO_EXT_WORDS` change the word counts.

## Notation

Arithmetic is in GF(2^8) with polynomial 0x11D and alpha = 0x02, so addition
and subtraction are both XOR. With n' = min(n, 255), position t < n' has the
location z_t = alpha^-(n'-1-t), and the extension symbol (position 255 when
n = 256) has z = 0. The check count is d-1, k = n-(d-1) and b is the first
root. The head is the first k places of the Newton order and the tail is the
last d-1. Tail lane j (0 <= j < d-1) holds the position at place k+j, and its
location is written tau_j.

## Column multipliers

The code is the generalized RS code c_t = v_t C(z_t) with deg C < k, where

```
v_t  = alpha^E(t) * P[255-n'+t] * Pinv[t]          for t < n'
E(t) = -((n'-1-t)(b+d-1-ext) + (n'+254)(255-n')/2)  mod 255
v_t  = 1                                            for the extension symbol
P[j] = (1+alpha)(1+alpha^2)...(1+alpha^j),  P[0] = 1,  j = 0..254
```

and Pinv holds the inverses of P. The ratio P[255-n'+t]/P[t] is the product of
(z_t - z_s) over the positions s that the shortening removes, once the
constant alpha to the sum of their exponents is split off. The factors are
(1 + alpha^m) with m the difference of the two position exponents. For n = 255
and n = 256 the ratio is 1.

The dual code has the multipliers w_t = z_t^-(b+d-2), with w = 1 for the
extension symbol, and the syndromes are S_j = sum of y_t w_t z_t^(d-2-j).
With F(x) the product of (x - z_t) over all n positions, v_t w_t F'(z_t) = 1
holds exactly. Every quantity the engine needs reduces to w_t, so **the engine
never uses v_t or the P tables**. The only factor per position is the value
scale

```
lambda_t = 1/w_t = z_t^(b+d-2) = alpha^-((n'-1-t)(b+d-2) mod 255),   lambda = 1 for the extension
```

The model keeps v_t only to check the form (`MultiplierTest`). If the plan's
generated tables are dropped, bth_newt has no generated RTL at all.

## Starting values (bth_newt)

Let T(x) be the product of (x - tau_j) over the d-1 tail lanes, monic of degree
d-1, and let Shat_i = S_(d-2-i). The starting value of tail lane j, the
time-domain syndrome in evaluation form, is

```
sigma_j = sum over i = 0..d-2 of Shat_i * q_(j,i)
```

where q_(j,i) are the coefficients of T(x)/(x - tau_j). The tail derivative
T'(tau_j), the product of (tau_j - tau_l) over the other tail lanes, comes from
the same division. Each lane runs it top coefficient first, from q = sigma =
D = 0:

```
for i = d-2 down to 0:
    q     = q * tau_j + T_(i+1)
    sigma = sigma + q * Shat_i
    D     = D * tau_j + q          (D ends as T'(tau_j))
```

T itself is built before, one factor per cycle on d coefficient lanes. The
whole erasure decoder needs no inverse and no product over the head. For
d-1 = 32 it takes 2(d-1) cycles plus a pipeline of about four.

This is the generalized encoder of the paper. With a_t = y_t/v_t, R_h the
polynomial of degree below k that interpolates a over the head and H(x) the
product over the head, sigma_j = (a_j - R_h(tau_j))/H(tau_j). That equals
eps_j w_j T'(tau_j), where eps = y - c is the difference to the codeword c that
agrees with y on the head, and w_j eps_j solves the transposed Vandermonde
system sum_j w_j eps_j tau_j^i = Shat_i. `ErasureDecoderTest` checks sigma
against the first form, computed by interpolation with galois.

The re-encoded value of a held-back tail lane, which a resume needs, is
c_j = sigma_j lambda_j / T'(tau_j).

## Tail row (bth_gmd)

The engine keeps two pairs (Lambda, K) in register sets A and B. Each tail lane
holds four values per set:

| Value | Meaning | Start in set A | Start in set B |
|---|---|---|---|
| Lambda | Lambda(tau_j) | 1 | 0 |
| Lambda' | Lambda'(tau_j) | 0 | 0 |
| Delta | Lambda(tau_j) sigma_j - K(tau_j) | sigma_j | 1 |
| Delta' | Lambda'(tau_j) sigma_j - K'(tau_j) | 0 | 0 |

Set A starts as Lambda = 1, K = 0 and set B as Lambda = 0, K = 1. Lanes at and
above d-1 are zero. Each set has an order omega = max(2 deg Lambda,
2 deg K + 1), which starts at 0 for A and 1 for B. The set of smaller order is
the low set. The two orders always differ in parity, so they are never equal.

A step changes one set, the target:

| Step | Lane update, f = tau_j + tau_p | Order |
|---|---|---|
| SHIFT(target, tau_p) | Lambda = f Lambda, Lambda' = Lambda_old + f Lambda', Delta = f Delta, Delta' = Delta_old + f Delta' | +2 |
| FORCE(target, a, b) | every value v = a v + b v_other | unchanged |

SHIFT multiplies the target by (x - tau_p) and clears its lane p. FORCE with
a = Delta_low(p) and b = Delta_high(p) clears lane p of the high set.

The control takes every decision on this row at one step per cycle. M is the
largest attempt, d-1-h rounded down to an even number, with h the number of
held-back positions. Lanes at and above M are never processed on a first pass.
A counter p_high holds the first lane that the high set does not yet meet.

1. Search the first lane j below M with Delta_low(j) nonzero, or take j = M.
   Every lane below p_high is zero in both sets, so a plain priority encoder
   over the low set's Delta is enough.
2. Record a checkpoint for every attempt m <= j not yet recorded.
3. Stop when j = M. The catch-up shifts still owed to the high set are dropped.
4. If p_high < j, shift the high set at tau_(p_high) and step p_high. This is a
   catch-up, and the high set's Delta at that lane is never zero.
5. Otherwise, if Delta_high(j) is nonzero, force the high set with
   a = Delta_low(j) and b = Delta_high(j). Then shift the low set at tau_j, set
   p_high = j+1 and swap the roles when the low order now exceeds the high one.

Each lane costs at most two steps, so a pass takes at most 2M <= 2(d-1) steps.
The swap only flips a low-set bit and moves no data. The points of the script
never decrease. A FORCE and the SHIFT after it use the same search result and
the same old values, so the tail row can do both in one cycle if the timing
allows. The schedule below counts them as two cycles.

After lane p, sets A and B form a reduced basis of the pairs that meet
Lambda(tau_j) sigma_j = K(tau_j) for every j < p. This is the Welch-Berlekamp
form of the modified Berlekamp-Massey algorithm of the paper, section V, with
the initialization (1, 0) and (0, 1) in place of the paper's.

### Checkpoints

Attempt m (m = 0, 2 ... M) erases the tail lanes m to d-2 and keeps the
conditions of lanes below m. Its candidate is the low set at its checkpoint.
If the low order is odd, no locator of degree m/2 or less exists and the
attempt fails. Otherwise e = omega/2 is the degree of Lambda. A pass has
M/2+1 checkpoints, at most 17.

| Field | Bits | Meaning |
|---|---|---|
| m | 6 | attempt, erasures s = d-1-m |
| steps | 7 | script length at the checkpoint |
| low | 1 | register set of the candidate |
| order | 7 | low order omega, even when a locator exists |

### Step script

A script word is 31 bits, and a pass writes at most 2(d-1) = 64 of them.

| Bits | Field | Meaning |
|---|---|---|
| [30] | kind | 0 SHIFT, 1 FORCE |
| [29] | target | 0 set A, 1 set B |
| [28:24] | point | tail lane of the step |
| [23:16] | location | tau of that lane |
| [15:8] | a | FORCE factor of the target, 0 for SHIFT |
| [7:0] | b | FORCE factor of the other set, 0 for SHIFT |

The script names physical sets, so a body row needs no role bit. The location
is redundant with the point and saves the body a lookup.

## Body rows (bth_gmd)

Lane i of body row r holds position 32r+i, so a word has ceil(n/32) rows
(8 for n >= 225). Each lane holds Lambda(z), Lambda'(z) and K(z) for both
sets, six bytes a lane and six 256-bit vectors a row, and its own location z_t.
A first pass starts every lane at Lambda = 1, Lambda' = 0, K = 0 in set A and
Lambda = 0, Lambda' = 0, K = 1 in set B.

A body row applies the script with the tail row's rules and f = z_t + tau_p,
so SHIFT gives Lambda = f Lambda, Lambda' = Lambda_old + f Lambda' and
K = f K. It runs two steps per cycle as two step units in cascade. A
checkpoint can fall between the two steps of a cycle, so the first unit's
output must be visible to bth_sel. At every checkpoint whose order is even,
the row reports for each head lane (t < n and t not in the tail) whether
Lambda_low(z_t) is zero, and the K_low and Lambda'_low values of those roots.
You can build the head mask from the tail list by clearing one bit per entry.
Tail positions also sit in body rows, and their Lambda values equal the tail
row's. The test checks this at every checkpoint.

## Candidates (bth_sel)

A candidate with an even order is valid when its root count equals e. The
roots are the head lanes with Lambda(z_t) = 0 and the tail lanes j < m with
Lambda(tau_j) = 0. Exact arithmetic then guarantees simple roots, nonzero
error values, a nonzero Lambda at every erased lane and a codeword, so the
syndrome check of the corrected word is a guard against faults only.

| Place | Value added to the received symbol |
|---|---|
| head root t | K(z_t) lambda_t / (T(z_t) Lambda'(z_t)) |
| tail root, lane j < m | Delta'_j lambda_j / (T'(tau_j) Lambda'(tau_j)) |
| erased lane j >= m | Delta_j lambda_j / (T'(tau_j) Lambda(tau_j)) |

T(z_t) is the product of (z_t - tau_j) over the tail, needed only at the head
roots of the chosen candidate (16 at most). An erased position changes exactly
when its Delta is nonzero, which needs no division. The distance is
GD = sum over received positions of (15 - r) + 15 h + 2 times the sum of r over
the changed received positions. ERRORS is e and ERASURES is s. The decision
follows the interface specification, section Decision.

## Step and cycle counts

The schedule test runs 32 worst-case RS(255,223) words (the 32 least reliable
symbols all wrong, 16 and 20 random errors, half the tail wrong) with the
acceptance limit open, so every word goes through the final replay. The table
gives the worst case of each stage.

| Stage | Plan | Model | Schedule assumed |
|---|---|---|---|
| sort and multipliers | 80 | 71 | bth_sort RTL as measured, no multipliers |
| erasure decoder | 150 | 68 | T in d-1 cycles, division in d-1, 4 of pipeline |
| tail row | 70 | 67 | one step a cycle, 64 steps, 3 of pipeline |
| body rows | 256 + row changes | 267 | 8 rows of 32 cycles, 1 per row change, 3 of pipeline |
| final replay and check | 130 | 89 | replay at two steps a cycle, T at the head roots in d-1 cycles, one correction a cycle |
| sum | about 700 | 562 | |

The script length depends on where the errors sit. A word whose e errors are
the least reliable symbols takes about d-1+e steps, because the high set has to
catch up over the correct tail lanes in front of them. An error-free word takes
no step. The longest random passes took exactly 2(d-1) steps, and none took
more.

## Results

| Check | Words | Attempts | With a candidate | Mismatches |
|---|---|---|---|---|
| every attempt against reedsolo, n 16 to 255 | 2,400 | 19,748 | 12,684 | 0 |
| decision against the rules of the specification | 2,400 | | | 0 |
| every attempt of n = 256 against the reedsolo-based reference | 600 | 5,048 | 3,456 | 0 |

For n = 256 the reference decodes the cyclic part with reedsolo. A codeword
whose extension symbol is erased or wrong is a codeword of the cyclic code
with d-2 roots within reach. One whose extension symbol is right lies in a
coset of the code with d-1 roots, which a scaled generator of the d-2 roots
selects. Both together find every codeword within reach. The special cases
(ties at the tail boundary, the extension in the tail, error-free words and
errors only in the head, d-1 wrong symbols in the tail, every check symbol held
back, RS(255,224) with 16 errors and one at the least reliable symbol, and the
RS(20,16) puncture example of the specification with GD 53) pass as well.

## Decisions

- The engine uses the dual multipliers only. bth_newt builds T and divides,
  and the generated tables of partial products are not needed.
- The tail row uses the reduced-basis form with orders, started from (1, 0)
  and (0, 1). The paper's start needs the first nonzero syndrome lane and a
  special first step. Both give the same candidates, because the minimal
  locator of every attempt is unique.
- The high set catches up lazily, one lane a step, and the catch-ups after
  the last decision are dropped. This is where zero discrepancies save steps.
- The tail row carries Delta' so that the errors inside the tail get values
  without K'. Body rows carry no K'.
- The script names physical sets and the checkpoint table names the low set,
  so no swap step exists.
- A first pass never processes the held-back lanes. They stay in the tail row
  untouched for a resume.
- bth_sort passes on only the tail list. The held-back positions take the last
  places in increasing position.

## Resume

For a symbol y_j that arrives in held-back lane j, y_j T'(tau_j)/lambda_j is
added to sigma_j, Lambda(tau_j) times that amount to Delta_j of each set and
Lambda'(tau_j) times it to Delta'_j. The newly received lanes are put in
their new order before the tail row continues from its saved state. These
formulas follow from the definitions above, but the model does not run a
resume yet, so check them before you build on them.
