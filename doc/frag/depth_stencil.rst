10.6 Depth and stencil
----------------------

The depth and stencil buffer of a tile holds one D24S8 value per sample. The
final buffer and the samples passed to the blend are those of processing
every covered sample of every primitive in sequence order, each against the
value left by the primitives before it. A primitive's samples at different
positions do not affect each other. HiZ rejection and the choice between
early and late tests never change the result.

A covered sample is tested with its depth z. This is the sample depth of
section 10.5, or, when the state's ``zout`` flag is set, the depth returned
by the shader for the sample's pixel, which is then used for all four samples
of the pixel. The face is the front face when the primitive is front facing
and the back face otherwise. The test runs in the steps below.

1. Stencil test. With ``sten`` set it passes when
   ``(ref & rmask) func (stencil & rmask)`` holds for the face's function,
   reference and read mask. With ``sten`` clear it passes.
2. Depth test. With ``ztest`` set it passes when ``z zfunc depth`` holds for
   the stored depth. With ``ztest`` clear it passes.
3. Stencil update. With ``sten`` set, the face's fail operation is applied
   when the stencil test failed, its depth-fail operation when the stencil
   test passed and the depth test failed, and its pass operation when both
   passed. The stored stencil becomes
   ``(stencil & ~wmask) | (op(stencil) & wmask)``.
4. Depth update. When both tests pass and ``ztest`` and ``zwrite`` are both
   set, the stored depth becomes z. With ``ztest`` clear the depth is never
   written.
5. The sample passes to the blend when both tests pass.

The compare functions are given below, with a the incoming value (z, or the
masked reference) and b the stored value.

============ ====== ========================
Function     Code   Passes when
============ ====== ========================
NEVER        0      never
LESS         1      a < b
EQUAL        2      a = b
LEQUAL       3      a <= b
GREATER      4      a > b
NOTEQUAL     5      a != b
GEQUAL       6      a >= b
ALWAYS       7      always
============ ====== ========================

The stencil operations are given below. Arithmetic is on 8 bits.

============= ====== ===========================================
Operation     Code   New value
============= ====== ===========================================
KEEP          0      unchanged
ZERO          1      0
REPLACE       2      the face's reference
INCR_SAT      3      stencil + 1, at most 255
DECR_SAT      4      stencil - 1, at least 0
INVERT        5      bitwise inverse
INCR_WRAP     6      stencil + 1 modulo 256
DECR_WRAP     7      stencil - 1 modulo 256
============= ====== ===========================================

When the state's ``discard`` flag is set, a pixel whose discard bit is set
in the shader's return has no effect at all. Its samples are neither
tested nor written, its stencil is not updated, and it is not blended. When
the flag is clear, the discard bits do not change the depth and stencil
result (the blend treats them as an error, section 10.7).

A tile prepared by a fast clear reads as ``zclear`` and ``sclear`` until a
sample is written. A loaded tile reads as the loaded D24S8 values.
