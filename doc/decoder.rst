Decoder algorithm specification
===============================

This is the arithmetic of the decode path, bit for bit. The reference model
follows it exactly, and the RTL must give the same decoded bits, CRC verdict
and path metrics for every input. Numbers are two's complement unless stated.
``sat(x, m)`` clamps x to the range -m to +m. ``>>`` is an arithmetic shift
right (rounding toward minus infinity).

Code construction
-----------------

Code construction is that of TS 38.212 section 5.3.1 and 5.4.1 with
n_max = 10 for decoding and n_max = 9 for encoding.

* UCI uses a CRC of 6 bits for 12 <= A <= 19 (n_PC = 3) and of 11 bits for
  A >= 20 (n_PC = 0). DCI and broadcast use 24 bits (n_PC = 0). K is A plus
  the CRC length.
* N = 2^n with n = max(min(n1, n2, n_max), 5). Here n1 is ceil(log2 E) - 1
  when E <= (9/8) 2^(ceil(log2 E) - 1) and K / E < 9/16, and ceil(log2 E)
  otherwise, and n2 = ceil(log2(8 K)).
* Repetition is used when E >= N. Otherwise puncturing is used when
  16 K <= 7 E, and shortening when it is not.
* With puncturing, the frozen set holds the u-domain indices J(n) for
  n < N - E. When 16 K <= 7 E it also holds the indices 0 to T - 1, with
  T = ceil(3N/4 - E/2) for E >= 3N/4 and T = ceil(9N/16 - E/4) otherwise. With
  shortening, the frozen set holds J(n) for n >= E. J is the sub-block
  interleaver of section 5.4.1.1.
* The information set holds the K + n_PC most reliable remaining indices of
  the reliability sequence (Table 5.3.1.2-1) restricted to indices below N.
* When n_PC = 3, n_PC - n_wm parity-check positions are the least reliable
  indices of the information set, where n_wm = 1 when E - K + 3 > 192 and 0
  otherwise. The remaining n_wm position is the index of minimum row weight
  (2^popcount(i)) among the K most reliable indices of the information set,
  and the most reliable of them wins a tie.
* The K information and CRC bits are placed at the non-parity-check positions
  of the information set in ascending index order. UCI uses no input
  interleaver. DCI and broadcast use the interleaver of section 5.3.1.1 with
  K_max = 164.

Rate recovery
-------------

Rate recovery turns the E received 8-bit LLRs into N channel LLRs of 6 bits in
mother-code order.

1. Undo the channel interleaver of section 5.4.1.3 when ``IBIL`` is set, to
   obtain the sequence e_0 to e_(E-1).
2. For each mother position j (0 to N - 1), find its sub-block position m with
   J(m) = j. Sum every e_k that carries it, in at least 13 bits without
   saturation. With repetition these are every k = m + t N below E. With
   puncturing it is k = m - (N - E) when m >= N - E, and with shortening it is
   k = m when m < E.
3. Shift the sum right by ``SCALE`` and saturate it to 8 bits:
   ``s_j = sat(sum >> SCALE, 127)``. The shift comes before saturation so
   that heavy repetition keeps its soft information.
4. With combining, ``s_j`` is added to the stored sum of the context and
   saturated (``s_j = sat(s_j + stored_j, 127)``), and the new ``s_j`` is
   stored back.
5. The channel LLR is ``c_j = sat(s_j, 31)``. A punctured position (no k
   carries it, puncturing) is 0. A shortened position (no k carries it,
   shortening) is +31.

Tree and LLRs
-------------

The decoder walks the SC tree of x = u G_N with G_N = F^(kron n), F = [[1, 0],
[1, 1]]. Level n holds the N channel LLRs, level 0 is a leaf. A node at level
t has 2^t LLRs alpha; its left child gets ``f(alpha[i], alpha[i + 2^(t-1)])``
and its right child ``g(alpha[i], alpha[i + 2^(t-1)], beta_left[i])`` for i <
2^(t-1), where beta_left are the partial sums of the left child. The partial
sums of a node are ``(beta_left XOR beta_right, beta_right)``. Leaf i, in
left-to-right order, is u_i.

* Channel LLRs are 6 bits (-31 to +31). Internal LLRs are 8 bits, in the
  range -127 to +127.
* ``f(a, b) = s * min(|a|, |b|)``, where s is -1 when exactly one of a and b
  is negative, else +1.
* ``g(a, b, u) = sat(b + a, 127)`` when u = 0 and ``sat(b - a, 127)`` when u
  = 1.
* The hard decision of an LLR lambda is ``hd = 1`` when lambda < 0, else 0.

Every path runs the same tree on its own LLRs and partial sums.

Path metrics
------------

Each live path p has a 12-bit unsigned metric PM[p] (0 to 4095). A register
M, also 12 bits, holds the pending normalization. At the start of a codeword
only path 0 is live, PM[0] = 0 and M = 0.

Every leaf (frozen, parity-check or information) does this, with all values
taken from before the leaf:

* ``M_next = min(PM[p] over live p) - M``. This is never negative.
* A path p that takes bit b at the leaf gets ``sat12(PM[p] - M + d |lambda_p|)``
  where ``d = b XOR hd(lambda_p)`` and ``sat12`` clamps to 4095.

The minimum therefore lags one leaf behind the metrics it is subtracted from,
which keeps it out of the one-cycle leaf loop, and the subtraction never
makes a metric negative.

Leaves
------

Frozen leaf
  Every live path takes bit 0.

Parity-check leaf
  Every live path takes the bit y0 of its parity-check register (below).

Information leaf
  Every live path p gives two candidates, one with bit ``hd(lambda_p)``
  (d = 0) and one with the other bit (d = 1). Each candidate has the key
  ``(metric, p, d)`` and keys are ordered by metric, then p, then d, smaller
  first. Keys are unique, so the order is total. Paths that are dead, or at or
  above the run-time L, give no candidate. The survivors are the
  min(L, number of candidates) candidates with the smallest keys.

  Because a metric never decreases with d, the d = 0 candidate of a path
  always has the smaller key of the two, also when both metrics saturate at
  4095. The filter therefore treats positions 2p (d = 0) and 2p + 1 (d = 1)
  as already sorted.

After the leaf every survivor is a live path. The number of live paths after
information bit k (counting from 1) is min(L, 2^k).

Slot assignment
~~~~~~~~~~~~~~~

Paths live in slots 0 to L - 1, and a slot's state is its LLRs and partial
sums (part of them by pointer, see "Storage"), CRC register, parity-check
register and metric. After an information leaf:

* A parent slot with one survivor keeps that survivor in its own slot.
* A parent slot with two survivors keeps its d = 0 survivor in its own slot.
  Its d = 1 survivor goes to the lowest-numbered free slot, where a slot is
  free when its old path has no survivor (dead slots included) and it is
  below L. Parents are served in ascending slot order.

The new path in a slot copies its parent's whole state and then takes its
bit. A slot whose old path has no survivor and that receives no child is
dead.

CRC and parity-check registers
------------------------------

Each path has a CRC register R of the job's CRC length, zero at the start.
At each information leaf, the path's bit b is shifted in:
``fb = b XOR R[msb]``, ``R = (R << 1) XOR (fb ? poly : 0)`` truncated to the
CRC length. The polynomials are those of section 5.1: CRC6 is 0x21 (D^6 + D^5
+ 1 without the D^6 term) and CRC11 is 0x621 (D^11 + D^10 + D^9 + D^5 + 1).
The CRC passes when R is zero after the last information leaf.

Each path has a 5-bit parity-check register y0 to y4, zero at the start. At
every leaf, before the bit is chosen, the register rotates (y0 takes y1, y1
takes y2, y2 takes y3, y3 takes y4, y4 takes the old y0). A parity-check leaf
takes bit y0. An information leaf with bit b then sets y0 = y0 XOR b. Jobs
without parity-check bits keep the register but never read it.

Simplified nodes
----------------

Unless the descriptor sets ``LEAF``, the walk stops at four kinds of node and
decides each of them without visiting its leaves. ``LEAF`` decodes leaf by leaf, exactly as
the sections above describe. This section says where the two differ.

Classification
~~~~~~~~~~~~~~

A node at level t (1 <= t <= n - 1, where N = 2^n) with first leaf i0 covers
the leaves i0 to i0 + 2^t - 1. The walk classifies every node that it is
about to enter, top down, and stops at the first one that is simplified:

* A node that holds a parity-check position of the job is never simplified.
* Rate-0: every leaf of the node is frozen.
* Repetition: every leaf is frozen except the last (i0 + 2^t - 1), which is
  an information leaf.
* Rate-1, at levels 1 to 4 only: every leaf is an information leaf.
* Single parity check (SPC), at levels 2 to 4 only: the first leaf is frozen
  and every other leaf is an information leaf.

The kinds are tried in this order. Any other node is walked as before, its
children classified in turn. The root (level n) is never simplified. A node
of two leaves (frozen, information) is a repetition node.

Node LLRs and penalties
~~~~~~~~~~~~~~~~~~~~~~~

The node LLRs alpha_0 to alpha_(2^t - 1) of path p are the LLRs that the walk
computes for the node (the f or g of its parent, 8 bits, saturated as
usual). Each live path gets two penalties, summed at full width without
saturation (at most 512 x 127, 16 bits)::

    P0[p] = sum of |alpha_i| over alpha_i < 0
    P1[p] = sum of |alpha_i| over alpha_i > 0

A simplified node is one step of the metric rule of a leaf: ``M_next = min(PM
over live) - M`` from the values before the node, and every new metric is
``sat12(PM[p] - M + P)`` with the penalty P of the bit that the path takes.

Rate-0 node
  Every live path takes beta = 0 with P = P0[p]. No candidates are formed.

Repetition node
  A decision step like an information leaf. For each live path p below L,
  ``m0 = sat12(PM[p] - M + P0[p])`` and ``m1 = sat12(PM[p] - M + P1[p])``.
  The candidate with d = 0 takes bit b0 = 1 when m1 < m0 and b0 = 0
  otherwise (bit 0 on a tie, also when both saturate). The keys are
  ``(m_b0, p, 0)`` and ``(m_(1 - b0), p, 1)``, so the d = 0 candidate always
  has the smaller key, and survivors and slot assignment follow the rules of
  an information leaf. The survivor's node bit is ``c = b0 XOR d``.

The node's bits are u = 0 at every leaf of a rate-0 node, and u = 0 except
u = c at the last leaf of a repetition node. Its codeword beta is all zero or
all c. Every later step sees the state that a leaf-by-leaf walk would have
after taking exactly these bits:

* CRC: a repetition node shifts its bit c in once. A rate-0 node leaves the
  CRC unchanged.
* Parity check: the register rotates once for every leaf of the node (2^t
  times), and a repetition node then sets ``y0 = y0 XOR c``.
* Partial sums: S_t is the node's codeword when the node is a left child,
  and every S_k with k < t reads as zero until the next left child at level k
  ends. The combine that follows takes c in place of the leaf bit.
* Survivor memory: a repetition node writes one row, (parent slot, c), like
  an information leaf. A rate-0 node writes none, so the traceback reads K
  rows as before.

Rate-1 and SPC nodes
~~~~~~~~~~~~~~~~~~~~

A rate-1 or SPC node at level t has Nv = 2^t <= 16 leaves. For each path its
positions are ranked by reliability: j_0 is the position with the smallest
``|alpha_j|``, j_1 the next, and so on, the lower position first when two
magnitudes are equal. Every slot keeps node registers for the length of the
node: its codeword beta (Nv bits), its entry slot e (the slot whose path it
descends from at node entry, whose alpha and ranking it uses) and, for SPC,
a toggle tau. At node entry every live slot s takes e = s and beta_j =
hd(alpha_j) for every j.

* Rate-1: tau is unused. The node makes S = min(L - 1, Nv) splits. Split k
  (k = 0 to S - 1) is on position j_k, with penalty 0 to keep beta and
  ``|alpha_(j_k)|`` to flip bit j_k.
* SPC: let par be the XOR of all beta_j at entry. The entry sets tau = par
  and, when par = 1, flips beta at j_0, which makes the parity even. The
  node makes S = min(L, Nv) - 1 splits. Split k (k = 0 to S - 1) is on
  position j_(k+1). A flip inverts beta at j_(k+1) and at j_0 and inverts
  tau. Its penalty is ``|alpha_(j_(k+1))| + |alpha_(j_0)|`` when tau is 0
  before the split and ``|alpha_(j_(k+1))| - |alpha_(j_0)|`` when it is 1,
  and keeping costs 0. The parity fix is folded into split 0: its keep
  penalty is ``par |alpha_(j_0)|``, and its flip penalty is that plus the
  flip penalty above, ``|alpha_(j_1)| + (1 - par) |alpha_(j_0)|`` in all.

Penalties are never negative, and a keep never costs more than its flip.
Every split is a decision step with the rules of a repetition node in which
P0 is the keep penalty and P1 the flip penalty: ``m0 = sat12(PM[p] - M +
P0)``, ``m1 = sat12(PM[p] - M + P1)``, keys ``(m0, p, 0)`` for the keep and
``(m1, p, 1)`` for the flip, one normalization per split, and the survivors
and slot assignment of an information leaf. A new slot copies its parent's
whole state, node registers included, and a flip survivor then applies its
flip. A split writes no survivor row and changes no CRC, parity-check or
partial-sum state. Every slot uses the alpha and ranking of its entry slot e.

A node with S = 0 (L = 1) makes no split. It is one metric step without
candidates, like a rate-0 node, with penalty 0 for rate-1 and ``par
|alpha_(j_0)|`` for SPC.

After its last split (or its single step) the node commits, for every live
slot: u = beta G_Nv (G_Nv is its own inverse), the CRC takes the u bits of
the node's information leaves in leaf order, the parity-check register
rotates once per leaf and takes y0 = y0 XOR u_j at every information leaf
as the leaf rules do, the partial sums take beta as the node's codeword,
and the survivor memory takes one row per information leaf in leaf order.
The first of these rows holds (e, u) of each slot and the others (s, u), so
the traceback reads the node's bits and continues in the entry slot. The
first leaf of an SPC node has u = 0 because the parity of beta is even.

Decoded bits may differ from a ``LEAF`` decode of the same input. Without
saturation a rate-0 or repetition node's penalty equals the sum of its
leaves' penalties, so the two differ where LLRs or metrics saturate, and at
rate-1 and SPC nodes, whose splits follow the ranking rather than the leaf
order.

After every decision step (an information leaf, a repetition node or one
split of a rate-1 or SPC node) the number of live paths is min(L, 2^steps),
where steps counts the decision steps so far.

Schedule
~~~~~~~~

The operation that computes a simplified node's LLRs runs chunk by chunk as
any other and still writes its level. Its outputs are summed into P0 and P1
per path, eight LLRs a cycle, P0 before P1, so a rate-0 or repetition chunk
takes three cycles of the sums (four for a chunk of 16 LLRs) and the next
chunk waits for them. A rate-0 or repetition node decides four cycles after
its last chunk reaches execute (five for chunks of 16 LLRs), a rate-1 or SPC
node enters after two. The walk then continues with the g at the lowest level
m >= t whose bit m of i0 is clear (or ends when the node holds the last
leaf). ``ogc_froz`` writes two flags with every 32-leaf mask word (every
leaf frozen; only leaf 31 information), so nodes of 32 leaves and more are
classified from the flags and smaller ones from the mask word.

The simplified nodes of the latency code (N = 1,024, K = 512, the UCI
construction) and their cycles are reported by ``make test-top-latency``.

A rate-1 or SPC node takes its LLRs from the one operation that writes
its level. Its splits go through the filter and slot assignment like
information leaves, and its survivor rows are written two a cycle from the
commit on, while the walk goes on.

Verdict and traceback
---------------------

After the last leaf the verdict takes the live slot whose CRC passes and whose
metric is smallest, the lowest slot on a tie. When no live slot passes, the
CRC fails and the verdict takes the live slot with the smallest metric, the
lowest slot on a tie. The decoded information and CRC bits are those of the
chosen path. The payload is the first A of its K bits in information-leaf
order.

Storage
-------

The arithmetic above does not depend on where the decoder keeps its state.
This section tells you where it does, because the checkers, the proofs and the
area figures refer to it. Two of its choices depart from the storage that the
requirements name. Both keep the feature as specified: every path's partial
sums and decoded bits, the best CRC-passing path or a failure flag, bit for
bit as above.

LLRs
~~~~

LLR levels 1 to 3 are in flops, one set per slot. Levels 4 to 9 are in four
single-port banks, {odd level, even level} x {lower half, upper half}, each
row holding 16 LLRs for every slot. Level 4 keeps both halves of its 16 LLRs in
one row of the lower even bank, so the operation that writes it is followed by
one bubble before level 3 reads it. A path reads the slot that its pointer
P[path][level] names and always writes its own slot. A clone copies the
parent's pointer row and a write at level t sets P[p][t] = p for every path.

Partial sums
~~~~~~~~~~~~

Let S_t be the codeword of the most recent left child at level t (2^t bits per
path). The g that writes level t reads S_t, 16 bits a cycle.

* S_0 to S_4 (31 bits per slot) are flops. Each leaf folds its bit into the
  levels whose left child contains it, and a clone copies the parent's bits.
* S_5 to S_8 are written once, when their left child ends, into one store
  per level (2, 4, 8 and 16 rows of 16 bits per slot). A store of 512 bits or
  less (levels 5 and 6 at ``MAX_L`` = 8, levels 5 to 7 at ``MAX_L`` = 4) is
  kept in flops and read at execute. A larger one is a single-port RAM read at
  issue. A second pointer table Q[path][level] (a slot index of log2 ``MAX_L``
  bits, 4 levels, every slot)
  names the slot a path reads. A clone copies the parent's Q row, and a write
  at level m sets Q[p][m] = p for every path. No stored partial sum is ever
  copied.
* S_9 has no store. Only the g at level 9 reads it, and that g takes each
  chunk as it is combined.
* A simplified node at level t commits as its last leaf with its bit (0 for
  rate-0). The flop levels below t are cleared for every slot, and each stored
  level from 5 to t - 1 is flagged zero. A combine reads a flagged level as
  zero, and the combine that next writes the level clears its flag. Every live
  path takes the same node, so one flag per level serves every path and a
  clone copies none.

When leaf i is decided, let m be the lowest level with bit m of i clear. The
nodes that end with leaf i are right children below level m and the left
child at level m. For m <= 4 the flops already hold S_m. For m >= 5 the
combine builds S_m in 2^(m-4) chunks of 16 bits, one chunk ahead of the g at
level m that reads it. Bit b of chunk c is::

    u_i XOR (S_k[b mod 2^k] for every k < 4 with bit k of b clear)
        XOR (S_4[b] when c is even)
        XOR (S_k[(16 c + b) mod 2^k] for every k from 5 to m - 1 with bit k of 16 c clear)

where every S_k is the one that the path reads through Q. ``ogc_dec_sched``
issues chunk 0 one cycle before the g and each further chunk with the g chunk
before it (``cmb_valid``, ``cmb_chunk``). The RAM stores of the levels below m
are read at issue, and the chunk is formed in the next cycle, written to the
path's own slot of the store of level m and registered for the g. The pass
reads only levels below m and writes only level m, so no RAM sees two accesses
in one cycle. The lead cycle costs one cycle per g at level 5 or above (31
cycles at N = 1,024), and keeps the combine out of the cycle of the g adder.

The sharing is safe for the reason that holds for the LLRs. Every path writes
its own slot of S_m in the same pass, and a store is overwritten only when the
next left child at its level ends, after every g and combine that needs its
old contents.

Departures from the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements place partial sums and decoded bits per path in flops,
copied on clone. The decoder departs from that in two places, for area.

1. Partial sums of levels 5 to 9 are not copied on clone. They are written
   once per left child into a store (RAM, or flops for the smallest levels)
   and shared through Q, or taken by the g as they are combined, as above. With every
   level in flops, ``ogc_psum`` measured 62,299 cells at ``MAX_L`` = 8 (about
   7.6 cells a bit for the flop, the copy select, the rotation and the
   update, ``make synth-default``), and the default build could not meet its
   150,000-cell target.
2. Decoded bits are not kept per path. Each information leaf writes one row of
   a survivor memory, the parent slot and bit of every slot, and after the
   verdict a traceback reads the rows backwards, one a cycle, from the chosen
   slot. The memory keeps even rows in one single-port bank and odd rows in
   another, so a rate-1 or SPC node writes two rows a cycle. Decoded bits in
   flops with their clone selects would cost about 41,000 cells at
   ``MAX_L`` = 8 and 18,000 at ``MAX_L`` = 4, at 5 and 4.5
   cells a bit (estimated from the flop partial sums above, which also carried
   update logic). On the unit allocations that puts the default build at about
   146,500 cells and the small build at about 80,000, with no room for the
   buffers that layout adds. The traceback time lies outside the verdict
   latency and inside the slot budget.

Search state
~~~~~~~~~~~~

The search state exists only in a build with the search, that is with the
encoder (``ENABLE_ENC`` = 1, see the unit interfaces, section "Build
parameters of the units"). The small build keeps the CRC register of 11 bits
per slot, and has no pattern walk, no syndrome step and no early stop. Its
survivor rows hold the parent slot and bit of every slot without the 8-bit
pattern value, 12 bits at ``MAX_L`` = 4, so each survivor bank takes two
``fakeram_512x8`` macros instead of three.

In downlink mode (section "Downlink search") the syndrome S and mask R of a
path take the place of its CRC register, which widens to 28 bits per slot
and keeps its copy on clone. The walk of the interleaver pattern is not
stored per code. It is read from the 164-entry pattern table from the start
of every entry, two entries a cycle, into a 16-entry FIFO ahead of the
decisions, and every survivor row keeps the pattern value of its bit, so the
traceback needs no second walk. Until the pattern is read to its end, a step
that writes survivor rows waits for the rows before it and for a value in
the FIFO for each of its own rows. The next slot assignment after a rate-1
or SPC commit waits until the commit's bits have drained into S and R, by
the row hold of the survivor memory (unit interfaces, section "Decoder").

The decoder units measured these cells, standard cells only, RAM macros
excluded, against their allocations:

.. list-table::
   :header-rows: 1

   * - Unit
     - Default build
     - Allocation
     - Small build
     - Allocation
   * - ``ogc_psum`` (flop sums, CRC, stores, traceback)
     - 15,201
     - 12,000
     - 7,752
     - 6,700
   * - ``ogc_llr``
     - 31,587
     - 34,000
     - 11,994
     - 14,000
   * - ``ogc_prune`` and ``ogc_dec_sched``
     - 9,394
     - 8,000
     - 3,862
     - 3,000
   * - ``ogc_dec_node`` (node LLR register and penalty sums) and
       ``ogc_dec_split`` (rate-1 and SPC node registers and ranking)
     - 5,519 and 8,467
     - 12,000 together
     - 2,805 and 3,614
     - 6,000 together

The default figures come from ``make synth-default`` and the small ones from
``make synth-small``. The worst setup slack is 155.1 ps in the default build
and 142.4 ps in the small build (ideal clock). Three structures are sized to
their values. A slot index has log2 ``MAX_L`` bits, so the pointer tables,
entry slots and survivor rows of the small build take 2 bits a slot where they
took 3. The keep and flip penalties leave ``ogc_dec_split`` in 7 and 8 bits,
which ``ogc_dec`` widens for ``ogc_prune``, in place of 16 bits with constant
upper bits at the port. ``ogc_dl_syn`` reads a syndrome bit only below bit 24
and gives 0 above it, where a CRC entry never points. The ``ogc_psum_store``
of the small build came out about 490 cells larger with the 2-bit pointers,
although its logic only lost a bit per compare. The other decoder units of
that build lost more than that, 52 pointer flops among them.

Most of the cells of ``ogc_psum`` in the small build are the flop stores of
levels 5 to 7 (896 bits at ``MAX_L`` = 4), which stay in flops because a RAM
macro would not take less than half their area.

Simplified nodes add 18,602 cells to the default build (120,866 against
102,264) and 9,395 to the small build (66,477 against 57,082), against the
same two targets run on the revision before them, the mask-word flags of
``ogc_seq`` included. That is over the 12,000 and 6,000 cells set aside for
the feature (see the known issues). ``ogc_dec_split`` and
``ogc_dec_node`` take most of it. Per slot, ``ogc_dec_split`` holds the
codeword, entry slot and toggle of a rate-1 or SPC node with their clone
selects, and per entry slot an eight-lane search with its ranking registers.
``ogc_dec_node`` holds the node LLRs of every slot in a register whose halves
swap, and adds eight of them a cycle in one adder tree per slot. The units
that grew are ``ogc_psum`` by 1,979 and 911 cells (commit of a rate-1 or SPC
node, survivor-row buffer and second survivor bank), ``ogc_prune`` and
``ogc_dec_sched`` by 1,556 and 997 (node metrics, classification and the
schedule of the sums), ``ogc_seq`` by 633 and 611 (mask-word flags) and the
glue of ``ogc_dec``. Both builds meet the clock in synthesis (worst setup
slack 46.6 ps in the default build and 223.9 ps in the small build, ideal
clock).

The downlink mode (section "Downlink search") added 4,093 cells to the default
build (125,384 against 121,291) and 3,417 to the small build (70,066 against
66,649), measured by ``make synth-default`` and ``make synth-small`` on the
revision that brought it and on the revision before it. The small build has
since left the search out, and the whole search feature may add 8,000 cells
to the default build, so 3,907 are left for its other units. Of the added
cells,
``ogc_dl_walk`` takes about 1,500 in both builds (the pattern table, the FIFO
and two reads of the CRC column table), ``ogc_dl_syn`` 1,447 and 791, and
``ogc_psum`` 1,161 and 507 (the 17 added bits of the CRC register of every
slot with their parent select). The RNTIs are held in ``ogc_dec`` for the
whole entry. Both builds meet the clock in synthesis (worst setup slack 205.0
ps and 292.3 ps, ideal clock). The default build's worst path runs from the
filter's survivor keys through the parent select into the widened CRC
register. Its slack moved between 29.6 ps and 278.7 ps, and the added cells by
about 500, over runs of this mode with small changes.

Segmented jobs
--------------

A segmented job decodes two codewords, each with A' = ceil(A / 2), K = A' +
11 and E_r = floor(E / 2). The first codeword takes received LLRs 0 to E_r - 1
and the second E_r to 2 E_r - 1. When A is odd, the first codeword's payload
begins with one filler bit of value 0. It is decoded and covered by the CRC
like any payload bit, and it is dropped when the two payloads are joined. The
joined payload is the first codeword's payload without its filler bit, then
the second codeword's payload. The job passes only when both CRCs pass.

``CRC0`` of the completion record is the first codeword's CRC and ``CRC1``
the second's, and ``CYCLES`` is the sum of both decodes. ``LAST_DEC_CYCLES``
holds the cycles of the latest codeword. When the second codeword fails
before it decodes (a read error or an abort), no payload is written, and
``CYCLES`` holds the first codeword's cycles if it decoded.

The second codeword takes the next channel-buffer slot that becomes free,
ahead of any job not yet taken, so the two codewords always decode back to
back. A job that waits for a busy combining context holds no slot.

Downlink search
---------------

A search entry (interface specification, section "Downlink blind search") is
decoded by the same list decoder, leaf by leaf with ``LEAF`` or with
simplified nodes without it, with every rule above except the CRC register
and the verdict, which this section replaces. The code is that of DCI: K = A
+ 24, n_PC = 0, n_max = 9, E = 108 AL, rate recovery without the channel
interleaver. There are no parity-check leaves.

Bit order
~~~~~~~~~

Let c_0 to c_(K-1) be the payload a_0 to a_(A-1) followed by the 24 CRC bits
p_0 to p_23 of TS 38.212 section 7.3.2, the last 16 scrambled by the RNTI.
The input interleaver of section 5.3.1.1 uses the 164-entry pattern
Pi_max. Walking Pi_max in order and keeping the values v >= 164 - K gives
v_0 to v_(K-1), and information leaf k (counting from 0 in ascending leaf
index) carries c'_k = c_(v_k - (164 - K)). So leaf k carries payload bit
a_i with i = v_k - 140 + A when v_k < 140, and CRC bit p_j with j = v_k - 140
when v_k >= 140. The walk depends only on K.

Syndrome and RNTI mask
~~~~~~~~~~~~~~~~~~~~~~

For a pattern value v < 140, the column col(v) is the 24-bit vector whose
bit j is the coefficient of x^(23 - j) in x^(163 - v) mod g(x), with g the
CRC24C generator of section 5.1. It does not depend on A. The start value
s0(A) has bit j equal to the coefficient of x^(23 - j) in x^(24 + A) (x^23 +
x^22 + ... + 1) mod g(x): the parity that 24 leading ones followed by A zero
bits give. With these, the 24 CRC bits of payload a are p = s0(A) XOR (XOR of
col(v) over the payload bits of value 1, v = i + 140 - A).

Each path has a 24-bit syndrome S and a 4-bit RNTI mask R, both part of its
state: a new path in a slot copies them from its parent with the rest of its
state. At the start of an entry S = s0(A) and R has bits 0 to NRNTI - 1 set.
Let x_(r,m) be bit 15 - m of RNTI r (the most significant bit first, as
section 7.3.2 scrambles). When a path takes bit b at information leaf k with
value v = v_k:

* v < 140: when b = 1, S = S XOR col(v).
* v >= 140 and j = v - 140 < 8: when b differs from S[j], R = 0.
* v >= 140 and j >= 8: for each r, bit r of R is cleared when b differs from
  S[j] XOR x_(r, j - 8).

S and R of a dead slot are not defined. A path with R = 0 is not removed. It keeps its metric and takes part in the
list rules like any other, so every path, metric and slot is exactly that
of the same decode without these checks. A simplified node applies the
rules to its u bits in leaf order when it commits, with the values v of its
information leaves in their order.

Early termination and verdict
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decision step that decides at least one CRC bit (an information leaf with v
>= 140, or a repetition node or the commit of a rate-1 or SPC node whose
information leaves include one) is a check step. Unless the descriptor sets ``FULL``, the decode stops after a
check step when no live path has R nonzero. The entry is then a miss, and it
counts as stopped early when the step did not end at leaf N - 1. There is no
traceback.

Otherwise, after the last leaf, the verdict takes among the live paths with
R nonzero the one with the smallest metric, the lowest slot on a tie. Its RNTI
index is the lowest set bit of its R. When no live path has R nonzero, the
entry is a miss, with no traceback. R never gains a bit, so a decode stopped
early would also have been a miss at its last leaf: ``FULL`` changes only the
cycles and the count of early stops, never a hit, its RNTI, its metric or its
payload.

Result
~~~~~~

A hit is traced back from the chosen path. Its information leaf k gives c'_k,
and with v = v_k the payload bit a_(v - 140 + A) for v < 140. The CRC bits are
dropped. The record carries the chosen path's metric PM as it stands after
the last leaf, and the RNTI index above.

Accuracy
--------

The fixed-point arithmetic above must stay within 0.25 dB of a
floating-point CA-SCL decoder with the same L (min-sum f, no saturation, no
normalization) at a frame error rate of 10^-2, on BPSK over AWGN, for N = 256
and N = 1,024, with ``LEAF`` set and with simplified nodes. The
floating-point decoder walks every leaf. ``make accuracy`` measures both
modes at every L and at two rates for each length, with E = N and K
including the 11 CRC bits. All three decoders see the same frames. The
fixed-point input is rounded to steps of 0.5 in LLR, clipped to 8 bits and
recovered with ``SCALE`` = 0. For each code and L the run climbs from Eb/N0 =
0 dB in steps of 0.25 dB until every decoder is below 10^-2, and each point
runs until every decoder has 100 failed frames. The crossing of each decoder
is found by log interpolation between the two points around it. Eb/N0 counts
the A payload bits.

.. list-table:: Eb/N0 at FER 10^-2 (``make accuracy``)
   :header-rows: 1

   * - L
     - N
     - K
     - Rate
     - Floating point
     - ``LEAF``
     - Gap
     - Nodes
     - Gap
   * - 1
     - 256
     - 64
     - 1/4
     - 3.88 dB
     - 3.92 dB
     - 0.04 dB
     - 3.93 dB
     - 0.04 dB
   * - 1
     - 256
     - 128
     - 1/2
     - 3.59 dB
     - 3.62 dB
     - 0.03 dB
     - 3.61 dB
     - 0.02 dB
   * - 1
     - 1,024
     - 256
     - 1/4
     - 2.31 dB
     - 2.35 dB
     - 0.03 dB
     - 2.34 dB
     - 0.03 dB
   * - 1
     - 1,024
     - 512
     - 1/2
     - 2.68 dB
     - 2.71 dB
     - 0.03 dB
     - 2.71 dB
     - 0.03 dB
   * - 2
     - 256
     - 64
     - 1/4
     - 2.86 dB
     - 2.89 dB
     - 0.04 dB
     - 2.89 dB
     - 0.03 dB
   * - 2
     - 256
     - 128
     - 1/2
     - 2.90 dB
     - 2.92 dB
     - 0.02 dB
     - 2.92 dB
     - 0.02 dB
   * - 2
     - 1,024
     - 256
     - 1/4
     - 1.72 dB
     - 1.78 dB
     - 0.06 dB
     - 1.78 dB
     - 0.05 dB
   * - 2
     - 1,024
     - 512
     - 1/2
     - 2.23 dB
     - 2.25 dB
     - 0.02 dB
     - 2.25 dB
     - 0.02 dB
   * - 4
     - 256
     - 64
     - 1/4
     - 2.33 dB
     - 2.36 dB
     - 0.03 dB
     - 2.37 dB
     - 0.04 dB
   * - 4
     - 256
     - 128
     - 1/2
     - 2.51 dB
     - 2.52 dB
     - 0.02 dB
     - 2.53 dB
     - 0.03 dB
   * - 4
     - 1,024
     - 256
     - 1/4
     - 1.36 dB
     - 1.40 dB
     - 0.04 dB
     - 1.41 dB
     - 0.05 dB
   * - 4
     - 1,024
     - 512
     - 1/2
     - 1.89 dB
     - 1.91 dB
     - 0.02 dB
     - 1.91 dB
     - 0.02 dB
   * - 8
     - 256
     - 64
     - 1/4
     - 2.02 dB
     - 2.07 dB
     - 0.06 dB
     - 2.07 dB
     - 0.05 dB
   * - 8
     - 256
     - 128
     - 1/2
     - 2.26 dB
     - 2.27 dB
     - 0.01 dB
     - 2.27 dB
     - 0.01 dB
   * - 8
     - 1,024
     - 256
     - 1/4
     - 1.16 dB
     - 1.20 dB
     - 0.03 dB
     - 1.20 dB
     - 0.04 dB
   * - 8
     - 1,024
     - 512
     - 1/2
     - 1.70 dB
     - 1.72 dB
     - 0.02 dB
     - 1.73 dB
     - 0.03 dB

Every gap is within the 0.25 dB target in both modes. Gaps are rounded after
the subtraction, so a gap can differ by 0.01 dB from the difference of the
rounded columns. The two points around each crossing ran 3,171 to 47,382
frames. With min-sum f a rate-0 node's penalty is the sum of its leaves'
penalties and a repetition node picks the candidates of the leaf-by-leaf
walk, but rate-1 and SPC nodes rank their own LLRs, so the two fixed-point
modes decode different frames. Their frame error rates differed at 135 of
the 176 points of the run, by at most 6 % of the rate and in both
directions, and their crossings differ by at most 0.01 dB in the table. ``make
accuracy ACCURACY_WORKERS=3`` took 392 s on three workers (1,027 s of CPU in
the sweeps). Only the LLR step of 0.5 was measured. The gap depends on the
LLR scaling of the demapper, which the specifications leave open.
