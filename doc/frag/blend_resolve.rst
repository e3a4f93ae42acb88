10.7 Blend
----------

The blend combines the shader color of a sample (the source s) with the
color held in the tile (the destination d) and the blend constant c of the
state. It runs per sample and per channel, with the color factors and
operation applied to R, G and B and the alpha factors and operation applied
to A. The arithmetic depends on the target format.

RGBA16F targets are blended in IEEE 754 binary32 with round to nearest even
at every step listed below, and no other rounding:

1. s, d and c are converted from fp16 to fp32. The conversion is exact, and
   an fp16 subnormal becomes a normal fp32 value.
2. The factors are formed in fp32 from the table below. A factor written as
   1 - x is the fp32 difference of 1.0 and x, rounded once.
3. The products ``Ps = s * Fs`` and ``Pd = d * Fd`` are fp32 products, each
   rounded once.
4. The operation forms ``Ps + Pd`` (add), ``Ps - Pd`` (subtract) or
   ``Pd - Ps`` (reverse subtract) as one fp32 addition, rounded once.
5. The fp32 result is rounded once to fp16, to nearest even. A magnitude that
   rounds above 65504 becomes infinity, and small results become fp16
   subnormals or zero.

The min and max operations ignore the factors. Min gives s when s < d and d
otherwise, and max gives s when s > d and d otherwise, both compared as
values. A comparison with a NaN is false, so a NaN source gives d, and
min(+0, -0) and max(+0, -0) also give d. The chosen fp16 value is stored
unchanged unless it is a NaN.

Every input is a multiple of 2^-24 no larger than 65505 in magnitude, so no
fp32 step can overflow or produce a subnormal. Infinities follow IEEE 754
(infinity times zero and the difference of equal infinities are NaN). Zero
signs follow IEEE 754 in round to nearest (an exact zero sum is +0). A NaN
result of any operation, a NaN input included, is stored as the fp16 value
0x7E00. A reference model can use the host's fp32 arithmetic for steps 2 to
4, or softfloat's ``f16_to_f32``, ``f32_sub``, ``f32_mul``, ``f32_add`` and
``f32_to_f16``, provided NaN results are replaced by 0x7E00.

RGBA8 targets are blended in integers. The source and the constant are
first converted from fp16 to unorm8. A NaN converts to 0, a value at or
below zero to 0, and a value at or above 1.0 to 255. Any other value x
converts to x * 255 rounded to the nearest integer, ties to even. Because x
has at most 11 significant bits, x * 255 is exact before this rounding. The
destination is the stored unorm8 channel. With factors on the same 0 to 255
scale, the integer sum v is ``s * Fs + d * Fd`` (add), ``s * Fs - d * Fd``
(subtract) or ``d * Fd - s * Fs`` (reverse subtract), where a negative v is
replaced by 0. The result is ``floor((v + 127) / 255)``, limited to 255.
Because 255 is odd, this is v / 255 rounded to the nearest integer. Min and
max give the smaller or larger of the unorm8 s and d.

The factors are listed below. In RGBA8 the value 1 is 255 and 1 - x is
255 - x. As, Ad and Ac are the alphas of the source, destination and
constant.

==== ======================= ===================== ==================
Code Factor                  Color (R, G, B)       Alpha
==== ======================= ===================== ==================
0    ``ZERO``                0                     0
1    ``ONE``                 1                     1
2    ``SRC_COLOR``           s                     As
3    ``INV_SRC_COLOR``       1 - s                 1 - As
4    ``DST_COLOR``           d                     Ad
5    ``INV_DST_COLOR``       1 - d                 1 - Ad
6    ``SRC_ALPHA``           As                    As
7    ``INV_SRC_ALPHA``       1 - As                1 - As
8    ``DST_ALPHA``           Ad                    Ad
9    ``INV_DST_ALPHA``       1 - Ad                1 - Ad
10   ``CONST_COLOR``         c                     Ac
11   ``INV_CONST_COLOR``     1 - c                 1 - Ac
12   ``CONST_ALPHA``         Ac                    Ac
13   ``INV_CONST_ALPHA``     1 - Ac                1 - Ac
14   ``SRC_ALPHA_SATURATE``  min(As, 1 - Ad)       1
==== ======================= ===================== ==================

In fp32 the saturate factor is As when As < 1 - Ad, and 1 - Ad otherwise.
Codes 15 and the operation codes 5 to 7 are reserved and behave as ``ZERO``
and add.

When ``blend_en`` is clear, the source replaces the destination (the fp16
source bits in RGBA16F, the unorm8 source in RGBA8). A channel whose
``wmask`` bit is clear keeps the destination. A sample is written only when
its bit is set in the sample mask and in the late-test pass mask, and the
shader did not discard its pixel. When the state's ``discard`` flag is clear
and the shader discards any pixel of a quad, the whole quad is left
unwritten and the discard error is raised. A tile prepared by a fast clear
reads as the clear color until a quad is written.

10.8 Resolve
------------

The resolved color of a pixel is the box filter of its four samples, per
channel. In RGBA8 the result is ``floor((s0 + s1 + s2 + s3 + 2) / 4)``. In
RGBA16F the four fp16 values are added exactly, the sum is divided by 4, and
the quotient is rounded once to fp16, to nearest even. The exact sum always
fits a binary64 significand, so a model can add in fp64 and round once to
fp16. When any sample is NaN, or samples hold infinities of both signs, the
result is 0x7E00. Otherwise, when any sample is infinite, the result is that
infinity.

Sample stores and loads copy the slot contents bit for bit in the element
order of section 5.6. A D24S8 load sets the HiZ range of every block of the
tile to [0, 2^24 - 1].
