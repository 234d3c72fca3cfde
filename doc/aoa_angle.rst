Angle unit
==========

``sfu_aoa_angle`` turns the sums of a frame into its result entry. It starts
on ``aoa_xprod_done``, finds the first path in one pass over the window and
normalizes P and the two energies at that tap. The CORDIC with the table
mapping and the divider for the quality figures then run side by side, and
the entry is pushed once the last of them and acquisition's OK end are both
in. The calibration sequence lives inside the unit and shares its CORDIC, so
the block's top instantiates ``sfu_aoa_angle`` alone.

The arithmetic is that of ``aoa_interface.rst`` ("Angle" and
"Calibration"), bit for bit. This page describes how the unit gets there.

First-path search
-----------------

The threshold depends on the largest E of the window, so a search in tap
order needs one pass for the peak and a second for the leading edge. We read
the taps from W − 1 down to 0 instead and mark tap k when

   E(k) > (q_n·F) >> 4 and 256·E(k) > q_p·E(j) for every tap j > k.

The earliest marked tap is exactly the first path. Let k_max be the lowest
tap that holds the peak. Every tap below k_max is judged against the final
peak, and for an integer E the test 256·E(k) > q_p·E_max is the same as
E(k) > (q_p·E_max) >> 8. A tap above k_max may be marked against a smaller
peak, but k_max itself is marked whenever E_max is above the noise term,
because q_p is below 256, and then no tap above it is the earliest mark. If
k_max is not marked, no tap is above the noise term and the frame has no
path.

Every read passes the port register, a two-stage add for E, a three-stage
product q_p·E and the judgment, seven stages in all. We keep the largest
q_p·E judged so far, which is the largest product of the taps above the one
being judged. After the scan the path tap is read once more for P, E_A and
E_B, which then hold on the port until the next frame. The noise term is
ready five cycles after the start, before the first judgment.

Both products come from ``sfu_aoa_factor_mul``, which cuts the value into
10-bit pieces. It copies the factor and forms three times the factor a cycle
ahead, so each piece's product is a sum of five rows picked by two bits of
the piece. A new factor therefore reaches the product a cycle after a new
value would. The factors are taken at the start and hold for the whole
search, so only the noise term, whose value is taken at the start too,
waits for that cycle.

Normalization and phase
-----------------------

σ comes from the bit length of \|Re P\| OR \|Im P\|, which equals that of
the larger magnitude, so no compare is needed. σ_A and σ_B come straight
from E_A and E_B. Three stages give x, y, e_A and e_B.

The CORDIC has one stage for the half turn and one per micro-rotation, 15
cycles in all, with x and y on 18 bits. After the half turn \|x\| and \|y\|
are at most 2^15, the 14 micro-rotations lengthen the vector by less than
1.647 and each floor shift adds less than one, so x and y stay below 76,400.
A one-bit tag travels with the valid and tells the angle's phase from the
calibration's.

The mapping takes seven stages. It forms ψ, clamps it to the span with lo
tested first, flips the sign bit of the clamped value to get u, picks T_i
and T_i+1 and multiplies the slope by the ten fraction bits. The slope is
multiplied by a three-bit and a two-bit piece of each five-bit half, the
pieces are joined into the two halves in the next stage and the halves in
the one after. The map result comes 23 cycles after the normalized values,
well before the quality result at 47, so the map never delays the push.
Only bits 25:10 of that product reach the angle, because the angle is taken
modulo 2^16 and always lies between T_i and T_i+1.

Quality figures
---------------

Both figures come from one ``sfu_div`` of the unit's own, instantiated with
a 51-bit dividend, a 32-bit divisor and a 16-bit quotient. The divider is
unchanged. We form 3d for it in our own two-stage adder, which has the value
ready in the divider's second cycle, as the pool does in the baseband. A
division takes 21 cycles, and the ratio goes first because its operands are
ready two cycles earlier.

x² and y² are built like e_A·e_B from four nibble products each, joined in
two stages, and x² + y² takes two more, one for each 16-bit half with the
carry registered between them. The coherence's operands are then ready six
cycles after the normalized values, long before the ratio's division ends.

.. list-table::
   :header-rows: 1

   * - Figure
     - Exponent
     - Dividend
     - Divisor
     - Special cases
   * - R
     - r = σ_B − σ_A + 8, from −14 to 30
     - e_B shifted left by r, or right by −r
     - e_A
     - e_A of 0 gives 65,535
   * - C
     - ε = 2σ − σ_A − σ_B + 15, from −29 to 61
     - x² + y² shifted left by ε, or right by −ε
     - e_A·e_B
     - e_A·e_B of 0 gives 0, and ε of 20 or more gives 65,535 unless x² + y² is 0

A right shift of the dividend keeps the floor exact, because
floor(floor(a / 2^k) / b) equals floor(a / (2^k·b)). An ε of 20 or more
always saturates, because σ is then at least 3, so x² + y² is at least 2^28
while e_A·e_B is below 2^32. That bound keeps the dividend within 51 bits.
A quotient that does not fit 16 bits raises the divider's overflow and
gives 65,535.

Entry and timing
----------------

The entry is assembled in the cycle after the last result and the OK end
are both in, and pushed with a registered ``aoa_result_push``. The tag
field is ``host_tag`` passed through, so an entry carries the host's counter
of its push cycle. An error end pushes its entry in the next cycle and drops
any computation in progress. A receive-path reset drops the computation as
well and pushes nothing, and the frame's entry then comes from
acquisition's ``ABORTED`` end.

The time from ``aoa_xprod_done`` to the push, with the OK end already in, is
fixed for a given W. It is W + 63 cycles for a frame with a path and W + 11
for one without. The unit testbenches print the measured range.

.. list-table::
   :header-rows: 1

   * - W
     - Done to push, path found (cycles)
     - Done to push, no path (cycles)
   * - 16
     - 79
     - 27
   * - 32
     - 95
     - 43
   * - 64
     - 127
     - 75

With the product unit's 300 cycles or so this leaves the result well inside
the 600 cycles after the marker symbol. The bound checker asserts at most
150 cycles.

Calibration
-----------

``sfu_aoa_cal`` watches the unit's own pushes. A start takes ``CAL_CFG``
(K, with 0 meaning 256, and the expected phase) and clears the count and
the sums. A pushed entry with status ``OK``, ``FIRST_TAP`` or
``OUTSIDE_SPAN`` adds the frame's x and y to 25-bit sums, unless a start or
an abort comes in the same cycle. The low 16 bits of each sum are added in
the cycle after the push and the high 9 bits, with the carry and the
frame's sign, in the cycle after that. After the K-th counted frame the sums are
normalized in three stages and wait for a free CORDIC cycle, then the
offset is the phase less the expected one. The sequence counts as running
until ``aoa_cal_done``, about 20 cycles after the K-th push, so a start or
an abort in that time still acts on it and no offset is written.

We share the angle unit's CORDIC rather than build a second one, which would
cost some 800 registers. The angle's request has priority, but the two
never meet in practice, because the calibration asks right after a push and
the next frame's request comes a whole preamble later.

Verification
------------

The unit testbenches in ``dv/aoa/unit/angle`` and ``dv/aoa/unit/cal`` hold a
reference written from the interface specification and a model of the
product unit's read port. They compare every field of every entry, and run
at W = 16, 32 and 64 and from a random start state (``aoa_angle_*`` and
``aoa_cal_*`` in ``dv/tests.txt``). ``aoa_angle_cordic`` checks the CORDIC
alone over 200,000 random vectors and the axes, diagonals and octant edges.
The bound checkers ``sfu_aoa_angle_checker`` and ``sfu_aoa_cal_checker``
assert one push per frame end, the push bound, reads inside the window, the
count never above K and the calibration's state changes.
