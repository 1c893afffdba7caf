import galois

from bnt_model import MODULI, two_adicity

# each small modulus is the largest prime c * 2^k + 1 below 2^(FIELD_W-1), with k by field width
ADICITY = {16: 12, 32: 24, 64: 32, 256: 32}


def derive(width, k):
    """Largest prime c * 2^k + 1 below 2^(width-1)."""
    limit = 1 << (width - 1)
    c = (limit - 2) >> k
    while c > 0:
        candidate = (c << k) + 1
        if candidate < limit and galois.is_prime(candidate):
            return candidate
        c -= 1
    raise ValueError("no prime of the form c * 2^%d + 1 below 2^%d" % (k, width - 1))


def check(width):
    """Return a list of problems with the modulus of one build (empty when good)."""
    modulus = MODULI[width]
    k = ADICITY[width]
    problems = []
    if not galois.is_prime(modulus):
        problems.append("not prime")
    if modulus >= 1 << (width - 1):
        problems.append("not below 2^(FIELD_W-1)")
    if two_adicity(modulus - 1) != k:
        problems.append("two-adicity %d, expected %d" % (two_adicity(modulus - 1), k))
    if width < 256 and derive(width, k) != modulus:
        problems.append("not the largest prime c * 2^%d + 1" % k)
    return problems


def main():
    for width, modulus in MODULI.items():
        problems = check(width)
        print("%3d  %#x  two-adicity %d  %s" % (width, modulus, two_adicity(modulus - 1), "ok" if not problems else ", ".join(problems)))


if __name__ == "__main__":
    main()
