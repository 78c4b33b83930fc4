#!/usr/bin/env python3
"""Print the basis changes of the composite-field AES S-box of gep_crypt_pkg."""

# GF(2^4) modulo x^4 + x + 1
def gf16_mul(a, b):
    p = 0
    for i in range(4):
        if b >> i & 1:
            p ^= a << i
    for i in (6, 5, 4):
        if p >> i & 1:
            p ^= 0b10011 << (i - 4)
    return p & 0xF


def aes_mul(a, b):
    p = 0
    for i in range(8):
        if b >> i & 1:
            p ^= a << i
    for i in range(14, 7, -1):
        if p >> i & 1:
            p ^= 0x11B << (i - 8)
    return p


# GF((2^4)^2) modulo y^2 + y + LAMBDA, element = high nibble * y + low nibble
def comp_mul(a, b, lam):
    ah, al, bh, bl = a >> 4, a & 0xF, b >> 4, b & 0xF
    hh = gf16_mul(ah, bh)
    high = hh ^ gf16_mul(ah, bl) ^ gf16_mul(al, bh)
    low = gf16_mul(hh, lam) ^ gf16_mul(al, bl)
    return high << 4 | low


def irreducible(lam):
    return all(gf16_mul(y, y) ^ y ^ lam for y in range(16))


def main():
    lam = next(l for l in range(1, 16) if irreducible(l))
    # Find a root of the AES polynomial x^8 + x^4 + x^3 + x + 1
    for beta in range(2, 256):
        powers = [1]
        for _ in range(8):
            powers.append(comp_mul(powers[-1], beta, lam))
        if powers[8] ^ powers[4] ^ powers[3] ^ powers[1] ^ powers[0] == 0:
            break
    # Columns of the map into the composite field are the powers of the root
    to_comp = powers[:8]

    def apply(cols, x):
        r = 0
        for i in range(8):
            if x >> i & 1:
                r ^= cols[i]
        return r

    back = [0] * 8
    for x in range(256):
        y = apply(to_comp, x)
        for i in range(8):
            if y == 1 << i:
                back[i] = x
    # Fold the affine map of the S-box into the map back
    def affine(b):
        r = 0
        for i in range(8):
            bit = (b >> i ^ b >> (i + 4) % 8 ^ b >> (i + 5) % 8 ^ b >> (i + 6) % 8 ^ b >> (i + 7) % 8) & 1
            r |= bit << i
        return r
    out_cols = [affine(back[i]) for i in range(8)]
    # Check every input against the S-box computed directly
    print("checking 256 inputs", flush=True)
    def inv(a):
        if a == 0:
            return 0
        return next(b for b in range(1, 256) if aes_mul(a, b) == 1)
    for x in range(256):
        ref = affine(inv(x)) ^ 0x63
        t = apply(to_comp, x)
        h, l = t >> 4, t & 0xF
        d = gf16_mul(gf16_mul(h, h), lam) ^ gf16_mul(h, l) ^ gf16_mul(l, l)
        e = next((v for v in range(16) if gf16_mul(d, v) == 1), 0)
        r = gf16_mul(h, e) << 4 | gf16_mul(h ^ l, e)
        assert apply(out_cols, r) ^ 0x63 == ref, x
    inverses = [next((v for v in range(16) if gf16_mul(a, v) == 1), 0) for a in range(16)]
    print("lambda", hex(lam))
    print("nibble inverses", ", ".join(f"{v:x}" for v in inverses))
    print("to_comp", ", ".join(f"8'h{c:02x}" for c in reversed(to_comp)))
    print("from_comp", ", ".join(f"8'h{c:02x}" for c in reversed(out_cols)))


main()
