Flow algorithm
==============

Dittander-OFA computes, for every pixel of the current frame, the displacement that
matches it to the previous frame, by pyramidal Lucas-Kanade with a fixed-point
arithmetic that is exact to the bit. This page defines that arithmetic and the order in
which the back end solves pixels. The reference model in ``dv/model/dof_model.py``
follows it line by line, and every expected value in the tests comes from that model.

Notation
--------

All quantities are integers. ``>>>`` is an arithmetic right shift, which rounds towards
minus infinity, and ``>>`` is the same shift on a non-negative value.
``clamp(v, lo, hi)`` limits ``v`` to ``[lo, hi]``. ``msb(v)`` is the index of the leading
one of ``v > 0`` (``floor(log2 v)``), and ``msb(0)`` is taken as 0. At level ``l`` the
frame is ``W_l`` by ``H_l`` pixels, and ``cx(x) = clamp(x, 0, W_l - 1)`` and
``cy(y) = clamp(y, 0, H_l - 1)``. Every read of a level image (I, Ix, Iy and J) uses
clamped coordinates, which replicates the edge pixels.

I is the pyramid of the current frame and J is the pyramid of the previous frame. The
flow ``d = (d.x, d.y)`` of a pixel at ``(x, y)`` is the displacement for which
``J(x + d.x, y + d.y)`` matches ``I(x, y)``. It points from the current frame back to
the previous one, and the output word reports its negation.

Pixels and pyramid
------------------

Input normalization
~~~~~~~~~~~~~~~~~~~

Every pixel is a 12-bit unsigned value. In 12-bit mode it is ``tdata[11:0]``. In 8-bit
mode it is ``tdata[7:0] << 4``. The remaining ``tdata`` bits are ignored.

Level sizes
~~~~~~~~~~~

Level 0 has the frame width and height, and every further level is half the size
rounded up::

    W_0 = width          W_(l+1) = ceil(W_l / 2)
    H_0 = height         H_(l+1) = ceil(H_l / 2)

A truncated frame uses the number of rows received as ``H_0``. The same sizes are used
by the pyramid, the DRAM layout, the stores and the schedule. When a truncated frame has
a usable reference, its J reads are clamped to its own level sizes, so the reference rows
beyond them are never read. At 1920x1080 the levels
are 1920x1080, 960x540, 480x270 and 240x135.

Binomial filter and decimation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Level ``l + 1`` is level ``l`` filtered by the 5x5 binomial kernel and decimated on
even columns and rows. With ``w = (1, 4, 6, 4, 1)``::

    S(X, Y)     = sum over i, j in -2..2 of w[i+2] * w[j+2] * P_l(cx(2X + i), cy(2Y + j))
    P_(l+1)(X, Y) = (S + 128) >> 8

``S`` is formed exactly (at most 256 x 4095, 20 bits), so the order of the horizontal
and vertical passes is free, and the result is again a 12-bit value.

Gradients and structure tensor
------------------------------

Gradients are central differences of the level's I image::

    Ix(x, y) = P(cx(x + 1), y) - P(cx(x - 1), y)
    Iy(x, y) = P(x, cy(y + 1)) - P(x, cy(y - 1))

Both are 13-bit signed values in ``[-4095, 4095]``. The window size is
``W = 5 + 2 * window_sel`` (5, 7, 9 or 11) and ``h = (W - 1) / 2``. The structure tensor
of pixel ``(x, y)`` sums over the window at clamped positions::

    Gxx = sum over u, v in -h..h of Ix(cx(x + u), cy(y + v))^2
    Gxy = sum of Ix * Iy,   Gyy = sum of Iy^2

A separable implementation (column sums updated by the entering and leaving rows, then a
running sum along the row) gives the same values because every sum is exact. The
determinant and trace are::

    det   = Gxx * Gyy - Gxy^2     (exact, never negative)
    trace = Gxx + Gyy             (unsigned 32-bit)

Confidence
~~~~~~~~~~

The confidence is a log-compressed ratio of det to trace. For ``v > 0`` let
``m = msb(v)`` and let ``f`` be the four bits just below the leading one, filled with
zeros where ``m < 4``: ``f = ((v << 4) >> m) & 15``. Then::

    Lg(v) = 16 * m + T[f]
    conf  = 0                                                  if det = 0 or trace = 0
    conf  = clamp(1 + ((Lg(det) - Lg(trace) + 512) >>> 2), 1, 255)   otherwise

``T[f]`` is ``16 * log2(1 + f / 16)`` rounded half up:

.. list-table:: Log table T
   :header-rows: 1

   * - f
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - T[f]
     - 0
     - 1
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 15

The RTL holds T as a constant table. ``Lg(v)`` lies within 2 of ``16 * log2(v)``, and
``det <= trace^2 / 4`` with ``trace < 2^32``, so the confidence never exceeds 249. One
confidence step is a quarter of an octave of det/trace. On textured 12-bit images at
W=11 the confidence is typically between 210 and 222.

Solver
------

The solver splits into a G side, which depends only on the tensor and runs once per
pixel and level, and a b side, which runs once per iteration.

G side
~~~~~~

G is block-normalized to 15 bits, its determinant is formed again at that precision, and
the determinant is normalized and inverted::

    sG    = max(0, msb(max(Gxx, Gyy)) - 14)
    a     = Gxx >> sG           (0 .. 2^15 - 1)
    c     = Gyy >> sG           (0 .. 2^15 - 1)
    b     = Gxy >>> sG          (-2^15 .. 2^15 - 1)
    det_n = a * c - b * b       (32-bit signed, |det_n| < 2^30)

G is singular when ``det_n <= 0``. Otherwise::

    sd = 30 - msb(det_n)        (1 .. 30)
    dn = det_n << sd            (2^30 .. 2^31 - 1)
    R  = floor(2^45 / dn)       (2^14 .. 2^15, 16-bit unsigned)

R is the quotient of a restoring subtract-and-shift division, which yields exactly the
floor above. Note that ``R = 2^14`` is reached (for ``dn`` close to ``2^31``) and
``R = 2^15`` for ``dn = 2^30``.

Warp and mismatch vector
~~~~~~~~~~~~~~~~~~~~~~~~

Flow inside a level is held in 1/64 px of that level. For each window tap
``(u, v)`` in ``-h..h`` and the current flow ``d``::

    px = 64 * (x + u) + d.x     xi = px >>> 6     fx = px & 63
    py = 64 * (y + v) + d.y     yi = py >>> 6     fy = py & 63

    J00 = J(cx(xi), cy(yi))          J10 = J(cx(xi + 1), cy(yi))
    J01 = J(cx(xi), cy(yi + 1))      J11 = J(cx(xi + 1), cy(yi + 1))
    Jsum = (64 - fx)(64 - fy) J00 + fx (64 - fy) J10 + (64 - fx) fy J01 + fx fy J11
    Jw   = (Jsum + 2048) >> 12
    It   = I(cx(x + u), cy(y + v)) - Jw

Each of the four sample coordinates is clamped on its own, and the tap position
``(x + u, y + v)`` enters the warp unclamped, while I, Ix and Iy are read at the clamped
tap position. Jw lies in ``[0, 4095]`` and It is an integer in ``[-4095, 4095]``
(13-bit signed), with no fraction bits. The mismatch vector sums over the window::

    bx = sum of Ix(cx(x + u), cy(y + v)) * It
    by = sum of Iy(cx(x + u), cy(y + v)) * It

b side and flow update
~~~~~~~~~~~~~~~~~~~~~~

b is block-normalized to 16 bits, the two numerators of ``G^-1 b`` are formed at that
precision, and the product with R is scaled back to 1/64 px::

    sb  = max(0, msb(max(|bx|, |by|)) - 14)
    bxn = bx >>> sb,  byn = by >>> sb      (-2^15 .. 2^15 - 1)
    nu  = c * bxn - b * byn                (32-bit signed)
    nv  = a * byn - b * bxn                (32-bit signed)
    e   = sb - sG + sd + 6 - 45            (-54 .. 7)
    du  = (nu * R + 2^(-e-1)) >>> (-e)     if e < 0
    du  = (nu * R) << e                    if e >= 0
    dv  likewise from nv
    d.x = clamp(d.x + du, -CX_l, CX_l)
    d.y = clamp(d.y + dv, -CY_l, CY_l)

The product ``nu * R`` has 47 bits. Every multiply wider than 16x16 (det, the
numerators times R) is built from 16-bit partial products, and the result equals the
exact integer expression. Because ``|d| <= CX_l`` before the update, an implementation
may saturate du and dv to a narrower width ahead of the clamp, provided the clamped
result equals the exact one.

Clamps
~~~~~~

At level ``l`` the flow is clamped, in 1/64 px of that level, to::

    CX_l = (127 * 64) >> l          CY_l = (V_RANGE * 64) >> l

.. list-table:: Clamps in 1/64 px of the level (V_RANGE = 31)
   :header-rows: 1

   * - level
     - CX_l
     - CY_l
     - level-0 pixels
   * - 0
     - 8128
     - 1984
     - 127, 31
   * - 1
     - 4064
     - 992
     - 127, 31
   * - 2
     - 2032
     - 496
     - 127, 31
   * - 3
     - 1016
     - 248
     - 127, 31
   * - 4
     - 508
     - 124
     - 127, 31

Both shifts are exact for ``l <= 5``, so ``CX_l = 2 * CX_(l+1)`` and
``CY_l = 2 * CY_(l+1)``. The vertical clamp keeps every J row sampled at level ``l``
inside the rows ``y - h - V_l`` to ``y + h + V_l + 1``, with ``V_l = ceil(V_RANGE / 2^l)``,
which the band holds.

Validity
~~~~~~~~

A pixel is valid at a level when the frame has a usable reference, G is not singular,
and ``conf >= max(conf_threshold, 1)``. A valid pixel is updated in every one of the K
iterations. An invalid pixel keeps its guess through all K iterations, and the guess is
also its final flow at that level, which the next finer level upsamples as usual.

A confidence threshold of 0 therefore behaves as 1. It cannot make a pixel with
``det = 0`` valid, because such a pixel carries confidence 0, which the output word
reserves for invalid vectors.

Coarse-to-fine guess
~~~~~~~~~~~~~~~~~~~~

The coarsest level ``L - 1`` starts from a zero guess, or from the prior map of the frame
before (see Prior flow). Level ``l < L - 1`` starts from the final flow F of level
``l + 1``, upsampled 2x bilinearly, per component::

    X0 = x >> 1      X1 = min((x + 1) >> 1, W_(l+1) - 1)
    Y0 = y >> 1      Y1 = min((y + 1) >> 1, H_(l+1) - 1)
    S  = F(X0, Y0) + F(X1, Y0) + F(X0, Y1) + F(X1, Y1)
    guess = (S + 1) >>> 1

The average ``S / 4`` is doubled to the finer level's units, which gives ``S / 2``
rounded half up. An even position repeats the coarse pixel that the decimation centred
on it, and the minimum replicates the last coarse column and row at the right and
bottom edges. The guess always lies within ``CX_l`` and ``CY_l``.

Output
------

Flow word
~~~~~~~~~

Level 0 produces one 32-bit word per pixel. The word reports the motion from the
previous frame to the current one, which is ``-d``, rounded to 1/32 px half up::

    out.x = (-d.x + 1) >>> 1
    out.y = (-d.y + 1) >>> 1

.. list-table:: Flow word
   :header-rows: 1

   * - bits
     - field
     - content
   * - 12:0
     - x
     - horizontal motion, signed, 1/32 px, ``[-4064, 4064]``
   * - 23:13
     - y
     - vertical motion, signed, 1/32 px, ``[-32 * V_RANGE, 32 * V_RANGE]``
   * - 31:24
     - conf
     - confidence, 1 to 255 for a valid vector, 0 for an invalid one

An invalid pixel writes confidence 0 and its rounded guess in x and y.

Median
~~~~~~

With ``median_en`` set, each valid word is replaced, component by component, by the
lower median of the valid words among its 3x3 neighbours that lie inside the frame,
itself included. For ``n`` such words the lower median is element ``(n - 1) >> 1`` of
the ascending list. The filter reads the rounded 1/32 px words before filtering, never a
filtered neighbour. The confidence is unchanged, and an invalid word passes unchanged.

Statistics
~~~~~~~~~~

Each frame reports the number of level-0 words with nonzero confidence, and for each
tile of an 8x8 grid the mean x and mean y of its valid words, taken after the median.
Column ``x`` belongs to tile column ``(8 * x) div W_0`` and row ``y`` to tile row
``(8 * y) div H_0``, where ``H_0`` is the configured height even for a truncated frame. With ``n`` valid words of sum ``s`` in a tile::

    mean = floor((2 * s + n) / (2 * n))        (n > 0)
    mean = 0                                   (n = 0)

which is ``s / n`` rounded half up. Each mean is a 16-bit signed value in 1/32 px.

Frames without a usable reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame without a usable reference runs on the normal schedule with every pixel of every
level invalid. Every flow is 0, every output word is ``0x00000000``, the valid count is 0
and every tile mean is 0.

Prior flow
----------

With ``prior_enable`` (FLOW_CFG.PRIOR_ENABLE) set, the final flow of the coarsest level
of a frame is kept as its prior map, and the next frame can start its coarsest level from
that map instead of zero. The finer levels are unchanged.

Prior map
~~~~~~~~~

Every frame with ``prior_enable`` set writes one prior word per pixel of level ``L - 1``::

    M(x, y) = (F.x(x, y), F.y(x, y))     if the pixel is valid at level L - 1
    M(x, y) = (0, 0)                     otherwise

F is the final flow of level ``L - 1`` after its K iterations, in 1/64 px of that level,
with the sign of ``d``. An invalid pixel writes zero even where it kept a nonzero guess,
so a vector never outlives the texture that produced it. A frame without a usable
reference therefore writes an all-zero map. The map is not filtered by the median. The
word layout and the DRAM address are in doc/interface.rst (Prior word, Regions).

When a frame uses the prior map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Frame N+1 uses the map of frame N when all of the following hold:

1. ``prior_enable`` is set in the configuration of frame N+1 and of frame N.
2. Frame N+1 has a usable reference, so frame N is the accepted frame just before it,
   its front end ended with all its rows, and its geometry and pyramid layout (the
   prior map's offset and pitch included) equal those of frame N+1.
3. Frame N had a usable reference itself.
4. Nothing that clears the reference flag happened between the starts of frame N and
   frame N+1 (doc/interface.rst, Reference validity), so ENABLE cleared while frame N's
   front end still runs keeps frame N+1 from the map even when frame N ends complete.

Otherwise the coarsest level starts from zero as before. The third condition keeps a
frame from reading the all-zero map of a frame without a reference, which would give the
same flow. A frame therefore starts from zero after reset, after ENABLE was cleared,
after an abort or AXI error, after a truncated, dropped or rejected frame, and after a
change of geometry or layout. The first frame after any of these has no usable
reference and writes every word as zero, the second runs without the map, and the third is the
first to use a map. A change of WINDOW, ITERATIONS, INPUT_12BIT, MEDIAN_EN or
CONF_THRESHOLD between frames keeps the prior map in use.

Coarsest-level guess
~~~~~~~~~~~~~~~~~~~~

A frame that uses the prior map starts pixel ``(x, y)`` of level ``L - 1`` from prior word
``M(x, y)`` of frame N, with no upsampling and no rounding::

    guess(x, y) = M_N(x, y)      0 <= x < W_(L-1),  0 <= y < H_(L-1)

Level ``L`` and V_RANGE are the same in both frames, so a map that the engine wrote
already lies within ``CX_(L-1)`` and ``CY_(L-1)``. A word outside them can only have been
written into the map by other means, and each of its fields is taken as a signed 16-bit
value and clamped::

    guess.x = min(max(M_N.x, -CX_(L-1)), CX_(L-1))
    guess.y = min(max(M_N.y, -CY_(L-1)), CY_(L-1))

The clamp keeps every J row that the guess samples inside the rows that the band holds.
A truncated frame N+1 uses only the rows of its own ``H_(L-1)``. The guess is then solved, clamped and marked valid or invalid as any other
guess, and an invalid pixel keeps it as its final flow, which the finer levels upsample.

Widths and ranges
-----------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - range
   * - pixel P, Jw
     - 12-bit unsigned
     - 0 .. 4095
   * - filter sum S
     - 20-bit unsigned
     - 0 .. 1,048,320
   * - Ix, Iy, It
     - 13-bit signed
     - -4095 .. 4095
   * - Gxx, Gyy
     - 31-bit unsigned
     - 0 .. 2,029,052,025
   * - Gxy
     - 32-bit signed
     - -2,029,052,025 .. 2,029,052,025
   * - trace
     - 32-bit unsigned
     - 0 .. 4,058,104,050
   * - det
     - 63-bit unsigned
     - 0 .. 4,117,052,120,156,600,625
   * - Lg(det), Lg(trace)
     - 10-bit, 9-bit unsigned
     - 0 .. 991, 0 .. 511
   * - conf
     - 8-bit unsigned
     - 0 .. 255
   * - a, c
     - 15-bit unsigned
     - 0 .. 32,767
   * - b, bxn, byn
     - 16-bit signed
     - -32,768 .. 32,767
   * - det_n
     - 32-bit signed
     - -2^30 .. 2^30
   * - R
     - 16-bit unsigned
     - 16,384 .. 32,768
   * - Jsum
     - 24-bit unsigned
     - 0 .. 16,773,120
   * - bx, by
     - 32-bit signed
     - -2,029,052,025 .. 2,029,052,025
   * - nu, nv
     - 32-bit signed
     - -2^31 + 2^15 .. 2^31 - 2^15
   * - nu * R, nv * R
     - 47-bit signed
     - below 2^46 in magnitude
   * - flow d.x, d.y (level 0)
     - 14-bit, 12-bit signed, 1/64 px
     - ``±CX_0``, ``±CY_0``
   * - out.x, out.y
     - 13-bit, 11-bit signed, 1/32 px
     - ``±4064``, ``±32 * V_RANGE``
   * - prior word M.x, M.y
     - 16-bit signed, 1/64 px of level ``L - 1``
     - ``±CX_(L-1)``, ``±CY_(L-1)``
   * - tile mean
     - 16-bit signed, 1/32 px
     - as out.x, out.y

Full-scale checkerboard
~~~~~~~~~~~~~~~~~~~~~~~

A 12-bit checkerboard of 2x2-pixel squares alternating between 0 and 4095 is the worst
case for every sum. Two columns apart lie in squares of opposite value, so
``|Ix| = |Iy| = 4095`` at every pixel that is not on the frame edge. At W=11 that gives
``Gxx = Gyy = 121 * 4095^2 = 2,029,052,025``, below ``2^31``, and a trace of
4,058,104,050, which exceeds ``2^31`` and is held unsigned. det is below ``2^62``.
Because It is an integer with ``|It| <= 4095``, every product ``Ix * It`` is at most
``4095^2``, and ``|bx|, |by| <= 121 * 4095^2``, below ``2^31``, on this image and on any
other. A single fraction bit on It would double that bound past the 32-bit range, which
is why It carries none. The case ``checkerboard`` in ``dv/tests/cases`` checks this
image against a shifted and an inverted copy of itself.

Back-end schedule
-----------------

Slots and groups
~~~~~~~~~~~~~~~~

The back end solves one pixel-iteration per slot. A slot lasts
``S = max(2, ceil(W / WARP_ROWS))`` cycles (3 at W=11 and WARP_ROWS=4). Time in the back
end is divided, from the first cycle ``t0`` of slot 0 of a frame (see Frames), into
periods of 16 slots followed by one maintenance cycle, in which the warp reads no store.
Slot ``n`` of the frame therefore starts at ``t0 + n * S + floor(n / 16)``. A slot either
issues one pixel-iteration or is idle, and periods continue through idle slots.

A row of a level is split into groups of 16 consecutive pixels starting at column 0, and
the last group holds the remaining ``W_l mod 16`` pixels if that is not 0. A group of
``n`` pixels is issued as K passes. Pass ``k`` issues iteration ``k`` of every pixel of the
group, left to right. Every pass but the last occupies ``max(n, P)`` slots and the last
pass occupies ``n`` slots, where ``P = max(16, ceil(LOOP_CYCLES / S))`` and
``LOOP_CYCLES`` is the number of cycles from the start of a slot to the first slot start
at which the updated flow of that pixel-iteration can be issued. ``LOOP_CYCLES`` is
``S + 34``: the mismatch arrives 21 cycles after the last cycle of the slot, the update 12
cycles after the mismatch, and the pixel can be issued again two cycles after its
update. P is therefore 16 at S = 3 and 18 at S = 2. Slots of a pass beyond its ``n``
pixels are idle. The groups of a row follow each other in column order with no
gap, so a row of level ``l`` occupies::

    slots(l) = sum over its groups of (K - 1) * max(n, P) + n

With K=1 that is ``W_l`` slots (1920 slots for a 1080p level-0 row).

Row selection
~~~~~~~~~~~~~

Rows of one level are solved in increasing order. The scheduler looks at the next
unchosen row of each level, takes the ready ones, and chooses the one with the smallest
key ``r << l`` (level-``l`` row ``r`` is first needed by level-0 row ``r << l``). On
equal keys the coarser level is taken. Rows are chosen ahead of their slots, so that
the tensors and the G side of a row's first pixels are prepared while earlier rows
issue (see Issue below). Readiness never depends on pixel values.

Level-``l`` row ``r`` is ready when all of the following hold:

1. Level-``l`` I rows up to ``min(r + h + 1, H_l - 1)`` are present.
2. For ``l < L - 1``, level-``(l + 1)`` rows ``floor(r / 2)`` and
   ``min(ceil(r / 2), H_(l+1) - 1)`` are complete in the coarse flow store.
3. Level-``l`` J rows ``max(0, r - V_l - h)`` to ``min(H_l - 1, r + V_l + h + 1)`` are
   resident in the band, with ``V_l = ceil(V_RANGE / 2^l)``.
4. For ``l >= 1``, the coarse flow store of level ``l`` has a free row, that is ``r`` is
   less than the number of released level-``l`` rows plus ``COARSE_ROWS`` (4).
5. For ``l = 0``, fewer than ``POST_ROW_BUFFERS`` (2) level-0 rows are chosen and not yet
   freed by the post unit.
6. For ``l = L - 1`` in a frame that uses the prior map, prior row ``r`` is present in
   the scheduler.
7. For ``l = L - 1`` in a frame with ``prior_enable`` set, fewer than
   ``PRIOR_ROW_BUFFERS`` (2) level-``(L - 1)`` rows are chosen and not yet freed by the
   post unit.

h is taken from the frame's own window size. For a frame without a usable reference the
band reports every J row resident without reading it. Terms 6 and 7 hold at once where
they do not apply, so a frame that does not use the prior map waits on no prior row. At
one level (``L = 1``) both the fifth and the seventh term apply to level 0.

A row is early when it meets every condition, except that its coarse rows of the second
term are only chosen, not yet complete. When no row is ready and fewer than four groups
wait in the issue queue, the early row with the smallest key is chosen by the same rule.
Its groups enter the issue queue at once, dof_grad prepares their tensors (and the preload
passes of a level's first row) while the coarse rows issue, and the coarse guesses are
built once the coarse rows are complete (Issue).

When no row is ready or, as above, early, the next level-0 row is also chosen if it meets
every condition but the fifth and fewer than ``POST_ROW_BUFFERS + 2`` (4) level-0 rows are
chosen and not yet freed. Its coarse rows must be complete, or only chosen where an early
row may be taken. Its tensors are then prepared while it waits for its flow row buffer
(Issue, rule 4).

Issue
~~~~~

Chosen rows are cut into groups, which wait in an issue queue of eight groups until
their first slot. The following rules fix the cycle of every choice and every issue.

1. A row is chosen in cycle ``c`` when one of the rows is ready on the events reported
   up to cycle ``c - 2``, or early on those events while fewer than four groups are in
   the issue queue in cycle ``c``, no chosen row is waiting to be cut into groups, and
   at least 5 cycles have passed since the previous choice.
2. A chosen row is cut into groups one row at a time. It is taken in the cycle after its
   choice, or in the cycle after the last group of the row before it has entered the
   queue if that is later, and its first group is offered 5 cycles after it is taken.
   Each group enters the queue in the first cycle in which it is offered, the queue has
   room and dof_grad accepts it, and the next group of the row is offered in the cycle
   after.
3. Every group takes the next ``n`` pixel contexts of a ring of 32, in the order in which
   groups enter the queue, and pixel ``i`` of the group owns context ``(b + i) mod 32``
   until the update of its last iteration. A context is taken again 32 pixels after it
   was last taken, so after a short group the next group does not wait for the contexts
   of the group two before it. An abort restarts the ring at context 0.
4. The group at the head of the queue starts at a slot start when no group is in
   progress, its first coarse guess has been written (at the coarsest level the zero
   guesses are ready at once), and the context of its first pixel is free and its G side
   solved. The first group of a level-0 row also needs one of the ``POST_ROW_BUFFERS``
   (2) flow row buffers, which it takes as it starts. Its passes then run as in Slots
   and groups.
5. A later pixel of the first pass whose context is not yet free, or whose G side is not
   yet solved, leaves its slot idle and is issued at the next slot start at which both
   hold. The rest of the group moves back by one slot for each such idle slot.

The coarse guesses of the first two groups of the queue are built in queue order, each
into a buffer of its own (four buffers taken in turn), once the build before it has
ended and the coarse rows of the group's row (second term of Row selection) are
complete. The build reads two words of each of the two coarse rows and then writes one
guess a cycle. At level ``L - 1`` of a frame that uses the prior map it reads instead the
four prior beats (16 words) of the group from its prior row, on the same cycles. In
either build the guess of pixel ``i`` of the group can be read ``11 + i`` cycles after
the cycle in which the group was taken for its build, so the group can start 11 cycles
after that cycle, and the next build can be taken ``n + 11`` cycles after it. Each read waits one
cycle for every coarse result word or prior beat that is written into the store that it
reads in its cycle, and the build moves back by the same number of cycles. The zero
guesses of level ``L - 1`` in a frame without the map are ready in the cycle after the
group is taken, and the next build can be taken in that cycle. The last group of a
coarsest row releases its prior row ``n`` cycles after its guesses are ready. dof_grad takes groups in queue order, forms one tensor every 2 cycles
and keeps each tensor until its context is free. For the first group of level-``l`` row
0 it first runs ``h`` preload passes over the first rows of the level, at 2 cycles per
pixel (``2 h W_l`` cycles), before the row's own pass. The G side solves each tensor
``SOLVE_G_LATENCY`` (23) cycles after the solver accepts it. With a fixed memory latency
and a given input timing these rules and the offsets of the units give every issue
cycle, and they are the same for any image content.

LINE_CYCLES counts no slot in which a group waits for a flow row buffer. The buffer of
level-0 row ``r`` must therefore be freed before the first slot of level-0 row
``r + 2``. At one level that is about ``S slots(0) - LOOP_CYCLES`` cycles after the
last result of row ``r`` (about 210 cycles for a 120-pixel row at S = 2), and with more
levels the coarse rows between two level-0 rows add to it.

Events
~~~~~~

The conditions change only at the following events, each a fixed number of cycles after
its cause. The fixed offsets are properties of the implementation and are given in the
unit specifications, so that for a fixed memory latency and a given input timing every
row's issue slot and completion cycle can be computed, and they are the same for any
image content.

.. list-table::
   :header-rows: 1

   * - event
     - cause
   * - I row present
     - the pyramid filter has written the last word of the row into the I store
   * - J row resident
     - the last read beat of the row has been written into the band (or, without a
       usable reference, the band has reached the row in order)
   * - coarse row complete
     - the final update of the row's last pixel, ``LOOP_CYCLES`` after the start of
       its last slot
   * - coarse row released
     - level-``(l + 1)`` row ``q`` is released at the start of the slot after the last
       slot of level-``l`` row ``min(2q + 1, H_l - 1)``, the last row that reads it
   * - I row released
     - level-``l`` I row ``q`` is released at the start of the slot after the last slot
       of level-``l`` row ``min(q + h, H_l - 1)``
   * - J row released
     - level-``l`` J row ``q`` is released at the start of the slot after the last slot
       of level-``l`` row ``min(q + V_l + h, H_l - 1)``
   * - level-``l`` preload done
     - dof_grad has run the ``h`` preload passes of level ``l``, which it starts when the
       first group of level-``l`` row 0 reaches the head of its queue
   * - flow row buffer taken
     - the first slot of a level-0 row
   * - flow row buffer freed
     - the post unit has passed the row's last word on toward the memory writes
   * - prior row present
     - the last read beat of the prior row has been received and its words are held
       by the scheduler, which is never earlier than the write response of the same
       row of the map being read
   * - prior row buffer taken
     - the first slot of a level-``(L - 1)`` row in a frame with ``prior_enable`` set
   * - prior row buffer freed
     - the memory writes have accepted the last write data of the prior row

Frames
~~~~~~

The back end takes a frame once the previous frame has ended, that is once the write
responses of its last flow row and of every prior row have returned and its statistics
have been passed on, and once the frame's front end has started. It then loads the frame's configuration and
ring offsets. Slot 0 starts ``t0`` = 22 cycles after the take (the cycle in which the
scheduler's ``back_start`` is high), and a slot starts in the first cycle in which its
pixel-iteration is on the scheduler's issue port. The slot and period count restart at
slot 0 of every frame, because the slot length follows the frame's own window size.
