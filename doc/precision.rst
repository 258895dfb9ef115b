Finite precision
================

Growth and rounding plan
------------------------

The equalizer and the combiner keep every product and every partial sum
exact. Each unit rounds once, at its output, and then saturates to 16 bits.
Products are registered straight out of the multipliers, and the adder trees
add at most three terms per node with a register after every level. So no
stage holds more than one multiplier or one three-input add (a 3:2
compressor and a carry-propagate adder).

Two details keep the trees short. The subtracted product of a complex
multiply (``ai·bi`` in ``a·b``, ``ai·br`` in ``conj(a)·b``) is registered as
its ones' complement, which is ``−p − 1``, and the missing one per product
is added back through a constant term of the tree. The rounding half
``2^(s−1)`` goes into the same constant term, so rounding costs no extra
add. After the last level a plain arithmetic shift right gives
``rnd(v, s)`` exactly.

Equalizer
~~~~~~~~~

One element has two samples per clock, and each sample has a real and an
imaginary tree of 17 terms: 8 taps times two real products, plus the
constant. The constant is ``2^10 + 8`` on the real part and ``2^10`` on the
imaginary part. Widths are in bits, signed.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
     - Nodes
     - Width
   * - 1
     - Input sample history (9 samples) and sideband registered
     - 
     - 12
   * - 2
     - Coefficient of the sample (active or shadow) times history sample,
       four real 16 × 12 products registered
     - 16 per part
     - 28
   * - 3
     - Tree level 1
     - 17 to 6
     - 30
   * - 4
     - Tree level 2
     - 6 to 2
     - 32
   * - 5
     - Tree level 3, rounding point at bit 11
     - 2 to 1
     - 33, rounded 22
   * - 6
     - Saturation to 16 bits and flag
     - 
     - 16

The sum can reach ``16 · 2^26 = 2^30`` in magnitude, so 32 bits would hold
it. The tree keeps 33 because it sizes every node by its number of terms.
The calibrated sample leaves the equalizer 6 clocks after the raw beat
enters it.

Combiner
~~~~~~~~

Each beam and sample has a real and an imaginary tree of ``8·NumElem + 1``
terms, 129 at full size: 64 complex products of two real products each,
plus the constant. The constant is ``2^(s−1)`` on the real part and
``2^(s−1) + 64`` on the imaginary part, with ``s = BEAM_CFG[b].SHIFT``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
     - Nodes
     - Width
   * - 1
     - Input sample history (5 samples per element), the weights of both
       samples and the shift registered
     - 
     - 16
   * - 2
     - Four real 16 × 16 products per complex product registered, constant
       terms registered
     - 128 per part
     - 32
   * - 3
     - Tree level 1
     - 129 to 43
     - 34
   * - 4
     - Tree level 2
     - 43 to 15
     - 36
   * - 5
     - Tree level 3
     - 15 to 5
     - 37
   * - 6
     - Tree level 4
     - 5 to 2
     - 39
   * - 7
     - Tree level 5, ``Y + 2^(s−1)``
     - 2 to 1
     - 40
   * - 8
     - Arithmetic shift right by ``s`` (0 to 31)
     - 
     - 40
   * - 9
     - Saturation to 16 bits and flag
     - 
     - 16

A product is at most ``2^30`` in magnitude (both operands at ``−2^15``), so
``|Y| ≤ 128 · 2^30 = 2^37`` and ``Y`` needs 39 bits. With the rounding half
added it still fits in the 40-bit sum. The beam sample leaves the combiner
9 clocks after the calibrated beat enters it.

The reduced build (``NumElem = 4``) has 33 terms per tree. Its trees keep
five levels, the last one only passing the sum on, so both builds have the
same latency. Its widths are 34, 36, 37, 38 and 38 bits.

The shift travels with each beat from the combiner input, so every sample
is formed with one shift value even while firmware changes
``BEAM_CFG.SHIFT``.

Null-depth study
----------------

The plan above keeps every product and sum exact, so the combiner rounds
once. We checked that this keeps the nulls of optimal weights, and measured
how far each width could shrink before the nulls or the SINR suffer. The
study also answers a claim of the first reference document (Development and
Implementation of an Adaptive Digital Beamforming Network for Satellite
Communication Systems, section Computer Simulation Results), which found that
truncating the multiplier's partial results toward zero gave deeper nulls
than rounding.

``make precision`` in dv/model runs the study (dv/model/precision_study.c)
and prints every table of this section. It takes about five minutes on one
core and exits with an error when the 50 dB requirement below is missed.

Datapath under study
~~~~~~~~~~~~~~~~~~~~

The study has its own integer model of the ingest, equalizer and combiner
arithmetic of doc/interface.rst, separate from the bit-exact model. Element
samples are 12-bit with full scale 2047. The equalizer holds its reset
coefficients (16384 on tap 0, so ``z = 8x``). The combiner forms full
16 × 16 products, sums them exactly, adds ``2^(s−1)``, shifts right by ``s``
and saturates to 16 bits. Weights that are optimal in double precision are
scaled so that their largest real or imaginary part is 32767 and then
rounded to the nearest integer.

Each sweep changes one thing from that datapath.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Sweep
     - Range
     - What else changes
   * - Weight width
     - 8 to 18 bits
     - The shift moves with the width, so the beam keeps its scale.
   * - Data width at the combiner input
     - 10 to 18 bits
     - Element samples are quantized straight to this width at the same
       backoff, with no equalizer. The shift moves with the width.
   * - Product width ``P``
     - 16 to 33 bits
     - The real and the imaginary part of each complex product (33 bits at
       full width) lose their ``33 − P`` low bits before the sum.
   * - Product rounding
     - toward minus infinity, toward zero, half up, convergent
     - Applies to the dropped bits of the product sweep.
   * - Beam shift
     - 15 to 19
     -
   * - Input backoff
     - 6 to 21 dB
     -

Scenario
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Parameter
     - Value
   * - Array
     - 16 elements at half-wavelength spacing for 28 GHz, 737.28 Msps
       complex samples, angles from broadside
   * - User
     - 16-QAM at 10°, power 0 dB, 600 Mbaud with root-raised-cosine pulses
       of rolloff 0.1 (600 MHz at the 3 dB points, 660 MHz occupied)
   * - Interferers
     - Gaussian noise with the same spectrum at −30° and at 45°, each 10 dB
       above the user
   * - Noise
     - White in space and time, 20 dB below the user at each element, so
       each interferer is 30 dB above the noise
   * - Backoff
     - 12 dB from full scale to the rms of I (or Q) of the element signal
   * - Constraints
     - Look direction 10° at −200, 0 and 200 MHz, response 1
   * - Weights
     - ``w = R^-1 C (C^H R^-1 C)^-1 f`` with ``R`` the exact
       interference-plus-noise covariance
   * - Band
     - 33 frequencies from −300 to 300 MHz, 18.75 MHz apart
   * - Beam shift
     - 17 (see below)
   * - Seed
     - 1

Every source arrives as a plane wave with its true delay at each element,
so the scene includes the squint of a 600 MHz signal at 28 GHz. The
scenario generator and the optimum are the double-precision path of the C
model (dv/model/ndb_scene.c), and ``make check`` in dv/model compares their
weights and SINR bound with SciPy.

We chose SNR 20 dB and the interference-plus-noise covariance because the
study has to see what the arithmetic does, which it cannot when the
double-precision nulls are already near 50 dB. The first table of the
results shows the other choices. An optimum nulls an interferer only as deep as its power over
the noise makes worthwhile, so at SNR 5 dB (interferers 15 dB over the noise)
the double-precision nulls are already at 49.8 dB. With the user inside
``R`` (the total covariance, which is what an adaptive beam converges to on
live data) the optimum also cancels the parts of the user's band that the
look constraints leave free, and at SNR 20 dB the nulls stop near 40 dB.
Note that this
page therefore shows the 50 dB requirement met for one scenario, not for
every scenario the block will see.

Measurements
~~~~~~~~~~~~

**Null depth.** A plane-wave tone from an interferer's direction, at the
interferer's level, is driven through the integer datapath for 24,576
samples, which hold a whole number of periods of every band frequency. The
DFT bin at the tone frequency gives the response. A tone from the look
direction at the user's level gives the main lobe. The null depth is the
ratio of the two responses per unit input amplitude, and the tables give the
worst of the 33 frequencies. "Weights alone" evaluates the quantized weights
in double precision instead.

**Floor.** The difference between the datapath's response and the response
of the double-precision weights, at the interferer's direction, in dB below
the main lobe and worst over the band. It is the arithmetic's own error, so
it bounds the null the datapath could hold whatever the optimum does. The
floor varies by a few dB from one setting to the next because the tones'
quantization error is deterministic.

**SINR loss.** The SINR of the quantized weights from the exact covariances,
with the datapath error power added to the interference and noise, against
the double-precision optimum (32.53 dB). The datapath error is the
mean-square difference between the integer beam output over a 32,768-sample
scene and the quantized weights applied in double precision to the unrounded
element samples.

Quantization noise is not correlated with a tone, so it falls mostly outside
the tone's bin and shows in the SINR loss rather than in the null depth. A
bias such as that of truncation toward minus infinity lands on the
band-centre bin and shows in both.

Results
~~~~~~~

.. table:: Double-precision optimum (nulls in dB below the main lobe, SINR in dB)

   ====  ==============  ==================  ======  ======  ======  ======
   SNR   look, MHz       covariance          null 1  null 2  SINR    bound
   ====  ==============  ==================  ======  ======  ======  ======
   5     0               interference+noise    40.8    32.5   17.82   17.90
   5     0               total                 37.1    33.2   17.43   17.90
   5     -200, 0, 200    interference+noise    58.9    49.8   17.56   17.90
   5     -200, 0, 200    total                 46.0    43.2   16.85   17.90
   20    0               interference+noise    47.7    43.7   32.81   32.90
   20    0               total                 25.7    27.2   15.03   32.90
   20    -200, 0, 200    interference+noise    65.7    61.1   32.53   32.90
   20    -200, 0, 200    total                 37.7    40.3   12.93   32.90
   ====  ==============  ==================  ======  ======  ======  ======

At the reset shift of 15 the beam saturates, because the reset equalizer
gain of 8 and full-scale weights leave no headroom. Shift 16 just fits and
17 leaves 6 dB, so the study runs at 17.

.. table:: Beam shift, as designed

   =====  =========  ============  ======  ======  =====  =========
   shift  saturated  largest beam  null 1  null 2  floor  SINR loss
   =====  =========  ============  ======  ======  =====  =========
   15         10815         54991    65.6    61.2   77.2     10.619
   16             0         27495    65.6    61.2   77.2      0.063
   17             0         13748    65.6    61.2   76.5      0.063
   18             0          6874    65.7    61.2   75.5      0.063
   19             0          3437    65.6    61.2   80.8      0.063
   =====  =========  ============  ======  ======  =====  =========

.. table:: As designed, shift 17

   ==============================  ======  ======  =====  =========
   weights                         null 1  null 2  floor  SINR loss
   ==============================  ======  ======  =====  =========
   double precision                  65.7    61.1                 0
   16-bit weights alone              65.5    61.1   97.1
   16-bit weights in the datapath    65.6    61.2   76.5      0.063
   ==============================  ======  ======  =====  =========

Saturated beam samples: 0. Largest beam sample: 13748. Clipped element samples: 73 of 1048576.

Requirement, nulls at least 50 dB below the main lobe: met (worst 61.2 dB).

.. table:: Input backoff, as designed, shift 17

   =======  =======  ======  ======  =====  =========
   backoff  clipped  null 1  null 2  floor  SINR loss
   =======  =======  ======  ======  =====  =========
   6          47569    65.6    61.1   76.5     12.059
   9           5041    65.5    61.1   82.7      2.955
   12            73    65.6    61.2   76.5      0.063
   15             0    65.4    61.2   85.0      0.006
   18             0    65.7    60.4   71.3      0.012
   21             0    65.2    61.0   65.1      0.023
   =======  =======  ======  ======  =====  =========

.. table:: Weight width, full products

   ====  =============  =============  ======  ======  =====  =========
   bits  weights alone  floor, alone   null 1  null 2  floor  SINR loss
   ====  =============  =============  ======  ======  =====  =========
   8              52.6           51.9    52.6    54.7   51.9      0.268
   9              54.0           55.8    60.3    54.0   55.8      0.129
   10             61.2           65.7    64.0    61.1   65.6      0.073
   11             60.5           71.3    66.6    60.6   71.3      0.065
   12             62.3           78.4    65.3    62.4   73.6      0.063
   13             61.5           81.4    66.1    61.6   78.5      0.063
   14             61.3           89.1    66.0    61.3   76.5      0.063
   15             61.2           93.8    65.8    61.2   77.8      0.063
   16             61.1           97.1    65.6    61.2   76.5      0.063
   17             61.1          104.4    65.8    61.2   76.5      0.063
   18             61.1          112.3    65.8    61.2   76.5      0.063
   ====  =============  =============  ======  ======  =====  =========

.. table:: Data width at the combiner input, 16-bit weights, full products

   ====  ======  ======  =====  =========
   bits  null 1  null 2  floor  SINR loss
   ====  ======  ======  =====  =========
   10      65.9    61.7   67.4      0.103
   11      65.2    60.7   65.8      0.071
   12      65.6    61.2   76.5      0.063
   13      65.5    61.2   88.9      0.061
   14      65.5    61.1   84.4      0.060
   15      65.5    61.1   88.9      0.060
   16      65.5    61.1   94.7      0.060
   17      65.5    61.1   94.7      0.060
   18      65.5    61.1   94.7      0.060
   ====  ======  ======  =====  =========

.. table:: Product width and rounding, worst null in dB below the main lobe

   ====  ===========  ===========  ===========  ===========
   bits  toward -inf  toward zero  half up      convergent
   ====  ===========  ===========  ===========  ===========
   16           53.6         61.5         61.2         61.2
   17           59.1         61.3         61.3         61.3
   18           61.2         61.3         61.2         61.2
   19           61.2         61.3         61.2         61.2
   20           61.2         61.2         61.2         61.2
   21           61.2         61.2         61.2         61.2
   22           61.2         61.2         61.2         61.2
   23           61.2         61.2         61.2         61.2
   24           61.2         61.2         61.2         61.2
   25           61.2         61.2         61.2         61.2
   26           61.2         61.2         61.2         61.2
   27           61.2         61.2         61.2         61.2
   28           61.2         61.2         61.2         61.2
   29           61.2         61.2         61.2         61.2
   30           61.2         61.2         61.2         61.2
   31           61.2         61.2         61.2         61.2
   32           61.2         61.2         61.2         61.2
   33           61.2         61.2         61.2         61.2
   ====  ===========  ===========  ===========  ===========

.. table:: Product width and rounding, floor in dB below the main lobe

   ====  ===========  ===========  ===========  ===========
   bits  toward -inf  toward zero  half up      convergent
   ====  ===========  ===========  ===========  ===========
   16           53.8         71.0         77.3         77.3
   17           59.4         77.8         78.5         78.5
   18           64.5         78.5         77.8         77.8
   19           68.9         77.8         76.5         76.5
   20           71.5         76.5         77.8         77.8
   21           73.6         76.5         77.8         77.8
   22           74.7         76.5         77.8         77.8
   23           76.5         77.8         76.5         76.5
   24           76.5         76.5         76.5         76.5
   25           76.5         76.5         76.5         76.5
   26           76.5         76.5         76.5         76.5
   27           76.5         76.5         76.5         76.5
   28           76.5         76.5         76.5         76.5
   29           76.5         76.5         76.5         76.5
   30           76.5         76.5         76.5         76.5
   31           76.5         76.5         76.5         76.5
   32           76.5         76.5         76.5         76.5
   33           76.5         76.5         76.5         76.5
   ====  ===========  ===========  ===========  ===========

.. table:: Product width and rounding, SINR loss in dB

   ====  ===========  ===========  ===========  ===========
   bits  toward -inf  toward zero  half up      convergent
   ====  ===========  ===========  ===========  ===========
   16          0.412        0.070        0.065        0.065
   17          0.150        0.065        0.063        0.063
   18          0.085        0.063        0.063        0.063
   19          0.068        0.063        0.063        0.063
   20          0.064        0.063        0.063        0.063
   21          0.063        0.063        0.063        0.063
   22          0.063        0.063        0.063        0.063
   23          0.063        0.063        0.063        0.063
   24          0.063        0.063        0.063        0.063
   25          0.063        0.063        0.063        0.063
   26          0.063        0.063        0.063        0.063
   27          0.063        0.063        0.063        0.063
   28          0.063        0.063        0.063        0.063
   29          0.063        0.063        0.063        0.063
   30          0.063        0.063        0.063        0.063
   31          0.063        0.063        0.063        0.063
   32          0.063        0.063        0.063        0.063
   33          0.063        0.063        0.063        0.063
   ====  ===========  ===========  ===========  ===========

.. table:: Product width and rounding, mean beam error in output LSB

   ====  ===========  ===========  ===========  ===========
   bits  toward -inf  toward zero  half up      convergent
   ====  ===========  ===========  ===========  ===========
   16          45.29         0.19         0.16         0.16
   17          22.30         0.37         0.37         0.36
   18          11.17         0.23         0.23         0.23
   19           5.60         0.19         0.19         0.19
   20           2.82         0.18         0.18         0.18
   21           1.43         0.18         0.18         0.18
   22           0.75         0.18         0.18         0.18
   23           0.41         0.18         0.18         0.18
   24           0.27         0.18         0.18         0.18
   25           0.21         0.18         0.18         0.18
   26           0.20         0.18         0.18         0.18
   27           0.19         0.18         0.18         0.18
   28           0.19         0.18         0.18         0.18
   29           0.18         0.18         0.18         0.18
   30           0.18         0.18         0.18         0.18
   31           0.18         0.18         0.18         0.18
   32           0.18         0.18         0.18         0.18
   33           0.18         0.18         0.18         0.18
   ====  ===========  ===========  ===========  ===========

Reading the tables
~~~~~~~~~~~~~~~~~~

The combiner as designed keeps the double-precision nulls (65.6 and 61.2 dB
against 65.7 and 61.1 dB), so the 50 dB requirement is met with 11 dB to
spare, and its own floor is 76.5 dB, set by the 12-bit element samples. The
0.063 dB of SINR loss comes from 73 clipped element samples at 12 dB backoff,
and 15 dB of backoff removes it. Weight width is what sets the floor, about
6 dB per bit from 51.9 dB at 8 bits to 97.1 dB at 16 bits for the weights
alone. Even 8-bit weights meet 50 dB here, but with only 2 dB to spare. Data width
moves the floor (67.4 dB at 10 bits, 94.7 dB at 16 bits) and the SINR loss
only a little. Does truncation toward zero beat rounding for this datapath?
No. With round half up even 16-bit products keep the floor (77.3 dB), while
truncation toward zero loses 6 dB of it there (71.0 dB) and has the higher
SINR loss (0.070 against 0.065 dB). Its
null column is 0.3 dB deeper at 16 bits only because its error happens to
partly cancel the double-precision residual. Truncation toward minus
infinity is the one poor choice below 23 bits. The real and the imaginary
part of every product carry a bias of half a dropped LSB, and the 64 products
add up to an offset (45 beam LSB at 16 bits) that sits on the band-centre
null. Convergent rounding matches half up because
exact ties are rare. The reference document worked with 8-bit data and
11-bit weights, where the product error is far larger than here. The
combiner as built drops no product bits, so the only rounding it has is the
final one.

What was not run
~~~~~~~~~~~~~~~~

The study uses one scenario and one seed. It does not cover lane mismatch
or an equalizer other than unity, the weights of an adapted beam (``wd − B·wa``
with a converged ``wa``), derivative constraints, or the four beams together.
The integer model is the study's own and is not checked against the RTL here.

Cascade null depth
------------------

A cascade sends each chip's partial beam as a 24-bit link sample with 4
guard bits below the output LSB, floored, and only the last chip rounds
(see the interface specification, section Multi-chip cascade). The floor on
every chip adds a bias of up to half a link LSB per chip, and a partial beam
that carries an interferer which only the whole array nulls must fit in the
4 bits of headroom. We measured both on arrays of 2 and 4 chips.

``make precision`` in dv/model also runs this part (dv/model/cascade_study.c
with the optimum in dv/model/ndb_cascade_optimum.c,
about 20 seconds, or alone with ``make cascade-precision``) and fails when a
cascade null of the design format is shallower than 50 dB. The scenario is
the one above (user at 10°, interferers at −30° and 45° each 10 dB above it,
20 dB SNR per element, three look constraints at −200, 0 and 200 MHz) on a
line array of 16, 32 or 64 elements. The study computes its own LCMV optimum
in double precision, with interferers of flat spectrum at 33 frequencies
across the band in place of the scene generator's spectra, which is limited
to 16 elements. Weights are quantized to 16 bits on one common scale for the
whole array. Each null is measured with a tone of 6 dB below full scale per
element through 12-bit elements, the unity equalizer (``z = 8x``), each
chip's exact sum, the link format and the last chip's rounding. The shift is
the smallest that keeps the main-lobe tone 6 dB below the output's full
scale. "One rounding" is the whole array's exact sum rounded once, for
comparison.

.. table:: Cascade null depth in dB below the main lobe, worst over the band (``make precision``)

   ======  ========  =====  ============  ======  ======  ========  ========
   chips   elements  shift  path          null 1  null 2  link sat  beam sat
   ======  ========  =====  ============  ======  ======  ========  ========
   1       16        19     double          67.1    62.6
                            16-bit alone    67.3    62.6
                            W 24, G 4       67.3    62.6         0         0
                            one rounding    67.3    62.6         0         0
   2       32        20     double          74.8    77.1
                            16-bit alone    74.7    77.0
                            W 24, G 4       74.6    77.1         0         0
                            W 24, G 2       74.5    77.1         0         0
                            W 24, G 0       74.5    74.2         0         0
                            one rounding    74.6    77.2         0         0
   4       64        21     double          87.6    87.9
                            16-bit alone    87.0    87.9
                            W 24, G 4       87.8    81.5         0         0
                            W 24, G 2       86.8    81.5         0         0
                            W 24, G 0       72.5    74.5         0         0
                            one rounding    87.9    81.5         0         0
   ======  ========  =====  ============  ======  ======  ========  ========

The design format (W = 24, G = 4) holds the nulls of a single rounding at 2
and 4 chips, 74.6 dB and 81.5 dB at worst, so the 50 dB requirement is met
with at least 24 dB to spare. No link sample and no beam sample saturated.
Without guard bits the 4-chip nulls lose 9 to 15 dB, because four floors
then add a bias of up to four output LSBs. With 2 guard bits they are within
1 dB of one rounding. The model test (``make -C dv/model test``,
dv/model/cascade_test.c) checks the same arithmetic bit for bit: a chain of
one chip equals the standalone output for every shift, and chains of 2 and
4 chips equal the whole array's link-format sum wherever no link sample
saturates, and stay within one LSB of a single rounding.

This part uses one scenario, tones of one amplitude, and interferers no
stronger than 10 dB above the user, so the 4 bits of headroom were not
pushed. Partial beams of stronger interferers, whose shares cancel only in
the sum, were not studied.
