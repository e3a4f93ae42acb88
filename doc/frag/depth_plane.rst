10.5 Depth plane
----------------

Every (primitive, tile) record that qm_setup sends to qm_raster carries the
three edges and a depth plane for the tile. The edges are those of section
10.2 after the exchange of vertices 1 and 2. A and B are unchanged, and the
C field holds the biased edge function E' evaluated at the tile origin
(x = 8192 tx, y = 8192 ty in 1/256 pixel). The depth plane is defined below
with integer operations only, so a reference model reproduces it bit for bit.

In what follows (xi, yi) and zi are the coordinates and the unorm24 depth of
vertex i after the exchange, A1, B1, A2 and B2 are the coefficients of edges 1
and 2, and D is ``area2``, which is positive after the exchange and never zero
for a triangle that reaches setup. The plane terms are computed in the steps
below, where floor rounds towards minus infinity.

1. ``dz1 = z1 - z0`` and ``dz2 = z2 - z0``.
2. ``NX = A1 dz1 + A2 dz2`` and ``NY = B1 dz1 + B2 dz2``.
3. ``GX = floor(2^27 NX / D)`` and ``GY = floor(2^27 NY / D)``. These are the
   depth slopes per 1/256 pixel in x and y, with 27 fraction bits.
4. ``PC = 2^27 z0 + GX (8192 tx - x0) + GY (8192 ty - y0)``, the depth at the
   tile origin with 27 fraction bits.
5. ``ZA = floor(GX / 8) mod 2^48``, ``ZB = floor(GY / 8) mod 2^48`` and
   ``ZC = floor(PC / 128) mod 2^48``. ZA and ZB are the slopes per 1/16
   pixel and ZC the depth at the tile origin, each with 20 fraction bits of a
   depth LSB.
6. ``ZMIN`` and ``ZMAX`` are the smallest and the largest of z0, z1 and z2.

NX and NY are below 2^49 in magnitude, and D lies between 1 and 2^49 - 1,
so every value fits a signed 128-bit integer. Only the low 55 bits of GX, GY and PC
affect ZA, ZB and ZC, and the hardware keeps them modulo 2^55.

qm_raster evaluates the plane for sample (sx, sy) of pixel (x, y) of tile
(tx, ty) at ``u = 16 (x - 32 tx) + sx`` and ``v = 16 (y - 32 ty) + sy``, the
offsets from the tile origin in 1/16 pixel (0 to 511). It forms
``t = (ZC + ZA u + ZB v) mod 2^48``, reads t as a signed 48-bit number, and
takes the sample depth ``z = floor((t + 2^19) / 2^20)``, limited to the range
0 to 2^24 - 1.

The sample depth is within one LSB of the exact plane value
``zs = (E0 z0 + E1 z1 + E2 z2) / D`` (unbiased edge functions at the sample)
at every covered sample of every triangle, for any vertex coordinates of the
16.8 format and any tile of a target up to 8192 x 8192. The argument follows.

- A covered sample has every E non-negative, so zs lies between 0 and
  2^24 - 1. With gx = NX / D and gy = NY / D the exact value at the sample is
  ``2^20 zs = 2^20 z(o) + 2^24 gx u + 2^24 gy v``, where z(o) is the exact
  depth at the tile origin.
- ``2^24 gx - floor(GX / 8)`` lies in [0, 1), so the ZA and ZB terms differ
  from the exact ones by less than u + v, at most 1020.
- ``2^27 gx - GX`` lies in [0, 1), and the magnitudes of 8192 tx - x0 and
  8192 ty - y0 are below 2^23 + 2^21. PC therefore differs from 2^27 z(o) by
  less than 2^24 + 2^22, and ZC differs from 2^20 z(o) by less than
  2^17 + 2^15 + 1.
- The unreduced sum ZC + ZA u + ZB v, formed before the modulo operations,
  therefore differs from 2^20 zs by less than 2^18, a quarter of an LSB. It
  lies well inside the signed 48-bit range, so t read as a signed number
  equals it, and the rounded depth is within 0.75 LSB of zs. The limit to
  the range 0 to 2^24 - 1 does not increase the distance, because zs lies in
  that range.

The bound holds whatever the slopes, because the products and sums that form
t are exact modulo 2^48. A sliver triangle can have slopes far above 2^24 per
pixel and still cover a sample at a vertex.
