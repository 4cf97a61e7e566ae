Decoder arithmetic
==================

Every number that the block computes is fixed below, and the reference model follows it
bit for bit. Segmentation, rate matching and the code itself are those of 3GPP TS
38.212 ("Multiplexing and channel coding"), sections 5.1 (CRC calculation), 5.2.2 (LDPC
code block segmentation), 5.3.2 (LDPC coding) and 5.4.2 (rate matching for LDPC code).
Where this chapter and the standard could be read two ways, this chapter decides.

Job parameters
--------------

The descriptor gives the transport block size ``A``, the base graph, ``G``, ``Qm``, the
layer count ``NL``, the redundancy version ``rv`` and ``TBS_LBRM``. The block derives the
rest as follows.

#. The transport-block CRC is CRC24A with ``L = 24`` when ``A > 3824``, otherwise CRC16
   with ``L = 16``. ``B = A + L``.
#. ``Kcb`` is 8448 for base graph 1 and 3840 for base graph 2. When ``B <= Kcb`` there is
   one code block without a code-block CRC (``C = 1``, ``K' = B``). Otherwise
   ``C = ceil(B / (Kcb - 24))`` and ``K' = B / C + 24``. A job whose ``B`` is not a
   multiple of ``C`` is a descriptor error.
#. ``Kb`` is 22 for base graph 1. For base graph 2 it is 10 when ``B > 640``, 9 when
   ``B > 560``, 8 when ``B > 192`` and 6 otherwise.
#. ``Zc`` is the smallest lifting size of Table 5.3.2-1 with ``Kb * Zc >= K'``, and the
   set index ``iLS`` is the table row that holds it.
#. ``K = 22 Zc`` (base graph 1) or ``10 Zc`` (base graph 2), ``F = K - K'`` filler bits,
   ``N = 66 Zc`` or ``50 Zc``.
#. ``Ncb = N`` when ``TBS_LBRM`` is zero. Otherwise
   ``Nref = floor(3 * TBS_LBRM / (2 * C))`` and ``Ncb = min(N, Nref)``.
#. ``k0`` is ``floor(n * Ncb / N) * Zc`` with ``n`` from the table below. Because ``N``
   is a multiple of ``Zc`` this is ``floor(n * Ncb / (d * Zc)) * Zc``.

   ====== ============ ============
   rv     base graph 1 base graph 2
   ====== ============ ============
   0      0            0
   1      17 (d = 66)  13 (d = 50)
   2      33 (d = 66)  25 (d = 50)
   3      56 (d = 66)  43 (d = 50)
   ====== ============ ============

#. With ``G' = G / (NL * Qm)``, block ``r`` receives ``E_r = NL * Qm * floor(G' / C)``
   when ``r <= C - (G' mod C) - 1``, and ``E_r = NL * Qm * ceil(G' / C)`` otherwise.

A descriptor is rejected with the descriptor-error status of the interface chapter when
any of these holds:

* ``A < 24``, or ``A`` not a multiple of 8,
* ``C > 152`` (``MAX_CB``), or ``B`` not a multiple of ``C`` (``C > 1`` only),
* ``Qm`` not one of 1, 2, 4, 6 and 8, or ``NL`` outside 1 to 4,
* ``G`` not a multiple of ``NL * Qm``, or ``G' < C``,
* an iteration limit outside 1 to 31,
* ``Ncb < K - 2 Zc``, or ``E_r > 16 * (Ncb - F)`` for any ``r``,
* a soft-buffer format of 3, or a scale above 4 with format 1 or 2,
* an address that breaks its alignment rule.

Circular buffer
---------------

Position ``k`` of the circular buffer (``0 <= k < Ncb``) is bit ``d_k`` of the encoded
block, which is codeword bit ``c_(k + 2 Zc)``, so position ``k`` lies in base-graph column
``2 + floor(k / Zc)`` at lane ``k mod Zc``. Positions ``K' - 2 Zc`` to ``K - 2 Zc - 1``
are filler.

Rate recovery
-------------

The soft bits of block ``r`` are the ``E = E_r`` values ``f_0 .. f_(E-1)`` in memory
order. Every byte of value -128 is read as -127 before any other step.

#. De-interleaving (section 5.4.2.2): ``e_(i * E / Qm + j) = f_(i + j * Qm)`` for
   ``0 <= i < Qm`` and ``0 <= j < E / Qm``.
#. Bit selection (section 5.4.2.1): ``e_0`` maps to the first non-filler position at or
   after ``k0``. Each following ``e`` maps to the next non-filler position, and the
   position after ``Ncb - 1`` is 0.
#. Accumulation. The recovered value ``s_k`` of position ``k`` is the exact sum of every
   ``e`` mapped to it in this transmission. It is kept in 12 bits, which the limit of
   16 hits per position makes exact. Positions that receive nothing have ``s_k = 0``.

Combining
---------

For every position ``0 <= k < Ncb`` the combined value is
``h_k = sat(p_k + s_k)``, where ``sat`` clamps to -127 .. 127 and ``p_k`` is the
decompressed stored code of position ``k`` when the block combines and 0 otherwise.
Saturation is applied once per transmission, after the exact sum. Filler positions take
``h_k = 127`` whatever was stored. The HARQ write-back stores ``compress(h_k)`` at
position ``k`` of the block's soft buffer in the job's format (interface chapter, Data in
memory), and positions ``Ncb`` to the end of the last storage unit are written as 0.
The decoder always works on ``h_k``, whatever the format.

Soft-buffer compression
-----------------------

A job's format gives the code width ``b`` (8, 6 or 4) and its scale ``k`` (0 to 4, taken
as 0 in format 0) the step. With ``M = 2^(b-1) - 1`` (127, 31 or 7):

* ``compress(x)`` of a combined value ``x`` in -127 .. 127 has the sign of ``x`` and the
  magnitude ``min(M, (|x| + h) >> k)``, where ``h = 2^(k-1)`` for ``k > 0`` and 0 for
  ``k = 0``. This rounds halves away from zero and saturates symmetrically, so no code is
  ``-M - 1``.
* ``decompress(c)`` of a stored code ``c`` has the sign of ``c`` and the magnitude
  ``min(127, |c| << k)``, where ``|c|`` of a code ``-M - 1``, which the block never
  writes, is ``M + 1`` (a stored -128 is therefore read as -127 in format 0).

Format 0 is the identity both ways. Filler positions therefore hold ``compress(127)``,
for example 16 in format 1 at ``k = 3`` and 7 in format 2 at ``k = 0``. The value is
requantized once per transmission, at write-back, so each position ``k`` of a compressed
job's buffer holds ``compress(sat(decompress(c_k) + s_k))``, where ``c_k`` is the code it
held before this transmission (or 0 when the block combines nothing) and ``s_k`` the exact
sum of this transmission's soft bits mapped to it, whatever the pipeline timing. In format
0 this is the saturated sum of every soft bit mapped to the position over all
transmissions, as before.

The recommended scale depends on the soft bits' quantization. For soft bits at 4 steps
per unit of LLR, as the testbench and the accuracy test produce them, it is 1 for format 1
and 2 for format 2.

Decoder input
-------------

The decoder works on the base graph's columns ``0 .. Nc - 1`` (``Nc`` is 68 or 52), each
a vector of ``Zc`` lanes. The a-posteriori value ``L[j][z]`` (APP, 8 bits) starts as:

* 0 in columns 0 and 1 (punctured),
* ``h_k`` with ``k = (j - 2) * Zc + z`` for ``k < Ncb`` (filler positions therefore 127),
* 0 for ``k >= Ncb``.

Every APP value stays in -127 .. 127 throughout.

Layered normalized min-sum
--------------------------

Row block (layer) ``l`` has the circulants ``(l, j)`` for which the base graph of the
job's set index has an entry ``P(l, j)``, and ``V = P(l, j) mod Zc``. Check ``(l, z)``
connects to variable lane ``(z + V) mod Zc`` of column ``j``, for ``0 <= z < Zc``.

Each layer keeps a check-to-variable message ``R[l][j][z]``, a 6-bit value in -31 .. 31.
All messages are 0 before the first iteration.

An iteration processes the layers once each, in the fixed layer order given by the layer
order table (the data file that the RTL order package and the model are both built from),
and every layer of the base graph is processed. The result is exactly that of processing
the layers one after another in that order. Within a layer no rule depends on the order in
which its columns are read.

For layer ``l`` with normalization factor ``alpha`` (1 to 16, in sixteenths), for every
lane ``z``, with ``v_j = (z + V_j) mod Zc`` for each column ``j`` of the layer:

#. ``Q_j = sat(L[j][v_j] - R[l][j][z])``, clamped to -127 .. 127.
#. The sign of ``Q_j`` is 1 when ``Q_j < 0`` and 0 otherwise. ``S`` is the exclusive or
   of the signs over the layer's columns.
#. ``m1`` is the smallest ``|Q_j|`` and ``m2`` the second smallest, counting repeats
   (two equal smallest values give ``m2 = m1``). ``jmin`` is a column that holds ``m1``.
   When several columns hold ``m1``, ``m1 = m2`` and the choice does not matter.
#. The magnitudes are normalized as ``n(m) = min(31, floor(alpha * m / 16))``, so
   ``n1 = n(m1)`` and ``n2 = n(m2)``.
#. The new message is ``R'[l][j][z] = (-1)^(S xor sign_j) * (n2 if j = jmin else n1)``.
   A magnitude of 0 gives 0 whatever the sign.
#. ``L[j][v_j] = sat(Q_j + R'[l][j][z])``, and ``R[l][j][z] = R'[l][j][z]``.

A layer's messages are stored compressed as ``n1``, ``n2``, the position of ``jmin`` in the
layer and the sign of every ``Q_j``, which reproduces ``R'`` exactly.

Normalization factor
--------------------

Iterations are numbered from 0. Without the adaptive option, iteration ``i`` uses
``alpha_i = table[min(i, 15)]``. With the adaptive option, ``alpha_0 = table[0]`` and, for
``i >= 1``, ``alpha_(i+1) = max(1, alpha_i - 1)`` when ``u_i >= u_(i-1)``, and
``alpha_(i+1) = alpha_i`` otherwise, where ``u_i`` is the unsatisfied-check count of
iteration ``i`` (below). ``alpha_1 = alpha_0``.

Checks, clean iterations and termination
----------------------------------------

The hard decision of an APP value is 1 when the value is negative and 0 otherwise.

* Check ``(l, z)`` of iteration ``i`` is computed from the hard decisions of the values
  ``L[j][v_j]`` as they are read for layer ``l`` in iteration ``i``, that is, before that
  layer's update. It is satisfied when their exclusive or is 0.
* ``u_i`` is the number of unsatisfied checks of iteration ``i`` over all layers and
  lanes ``0 .. Zc - 1``.
* Iteration ``i`` is clean when ``u_i = 0`` and no update in it changed the hard decision
  of any APP value.

After a clean iteration the hard decisions equal those read in the iteration, so the
syndrome of the block's hard decisions is zero. The block's CRC is then checked over the
first ``K'`` hard decisions ``c_0 .. c_(K'-1)`` (``c_k`` is column ``floor(k / Zc)``,
lane ``k mod Zc``). The CRC is CRC24B when ``C > 1`` and otherwise the transport-block CRC
(CRC24A or CRC16). It matches when the remainder of the ``K'`` bits, parity included, is 0.

With early termination enabled, a block stops after the first clean iteration whose CRC
matches, and passes. Otherwise it runs until the iteration limit ``T``. When it reaches
``T`` and iteration ``T - 1`` was clean, it passes if the CRC matches. When iteration
``T - 1`` was not clean, the core runs one check pass that reads every layer without
updating and computes every check from the final hard decisions. The block passes when
every check is satisfied and the CRC matches. A block that does not pass fails.

The decoded bits are the hard decisions of the final APP values, which are those after the
iteration at which the block stopped. The block status reports whether the CRC of these
final hard decisions matches, whatever decided the pass. Iterations used is the number of
update iterations run, from 1 to ``T``. The check pass is not counted. An aborted block reports no pass.

CRCs
----

The CRCs are those of section 5.1, computed with a zero initial register, no reflection and
no final inversion, most significant bit first:

========= =========================================================
CRC       generator
========= =========================================================
CRC24A    D^24 + D^23 + D^18 + D^17 + D^14 + D^11 + D^10 + D^7 + D^6 + D^5 + D^4 + D^3 + D + 1
CRC24B    D^24 + D^23 + D^6 + D^5 + D + 1
CRC16     D^16 + D^12 + D^5 + 1
========= =========================================================

When ``C > 1`` the transport block's bits are the first ``K' - 24`` bits of each block in
block order, and its CRC24A matches when the remainder over the ``A + 24`` bits is 0. When
``C = 1`` the transport-block CRC is the block's own CRC.
