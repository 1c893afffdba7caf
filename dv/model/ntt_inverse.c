#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef unsigned __int128 wide_t;

static const char usage[] =
    "usage: ntt_inverse MODULUS FIELD_W LOG_N SEED ROOT COSET_GEN OUT\n"
    "  writes x[i] = N^-1 * g^i * sum over k of X[k] * w^(i*k) for the seeded X, one\n"
    "  element a line in hex, with MODULUS, ROOT (w) and COSET_GEN (g) in hex and in plain\n"
    "  form, FIELD_W at most 64\n";

static uint64_t modulus;

static uint64_t add_mod(uint64_t a, uint64_t b)
{
    wide_t sum = (wide_t)a + b;
    return (uint64_t)(sum >= modulus ? sum - modulus : sum);
}

static uint64_t sub_mod(uint64_t a, uint64_t b)
{
    return a >= b ? a - b : (uint64_t)((wide_t)a + modulus - b);
}

static uint64_t mul_mod(uint64_t a, uint64_t b)
{
    return (uint64_t)((wide_t)a * b % modulus);
}

static uint64_t pow_mod(uint64_t base, uint64_t exponent)
{
    uint64_t result = 1 % modulus;
    while (exponent) {
        if (exponent & 1)
            result = mul_mod(result, base);
        base = mul_mod(base, base);
        exponent >>= 1;
    }
    return result;
}

/* the seeded sequence of the testbench's fill command, low word of each slot */
static uint64_t splitmix(uint64_t state)
{
    uint64_t mixed = state + 0x9e3779b97f4a7c15ULL;
    mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ULL;
    mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebULL;
    return mixed ^ (mixed >> 31);
}

static uint64_t seeded_element(uint32_t seed, uint64_t index, unsigned field_w)
{
    uint64_t word = splitmix((uint64_t)seed << 32 | (index & 0x3fffffffULL) << 2);
    if (field_w < 64)
        word &= (1ULL << field_w) - 1;
    return word % modulus;
}

static int parse_hex(const char *text, uint64_t *value)
{
    char *end;
    if (strncmp(text, "0x", 2) == 0)
        text += 2;
    if (*text == '\0' || strlen(text) > 16)
        return 0;
    *value = strtoull(text, &end, 16);
    return *end == '\0';
}

static int parse_dec(const char *text, unsigned long long *value)
{
    char *end;
    if (*text == '\0')
        return 0;
    *value = strtoull(text, &end, 10);
    return *end == '\0';
}

static uint64_t bit_reverse(uint64_t index, unsigned bits)
{
    uint64_t reversed = 0;
    for (unsigned bit = 0; bit < bits; bit++)
        reversed |= ((index >> bit) & 1) << (bits - 1 - bit);
    return reversed;
}

int main(int argc, char **argv)
{
    uint64_t root, coset_gen;
    unsigned long long field_w, log_n, seed;

    if (argc != 8 || !parse_hex(argv[1], &modulus) || !parse_dec(argv[2], &field_w) ||
        !parse_dec(argv[3], &log_n) || !parse_dec(argv[4], &seed) ||
        !parse_hex(argv[5], &root) || !parse_hex(argv[6], &coset_gen)) {
        fputs(usage, stderr);
        return 2;
    }
    if (field_w < 2 || field_w > 64 || modulus < 3 || !(modulus & 1) ||
        (field_w < 64 && modulus >> field_w) || log_n < 1 || log_n > 30 ||
        seed > 0xffffffffULL || root >= modulus || coset_gen >= modulus) {
        fputs("ntt_inverse: argument out of range\n", stderr);
        return 2;
    }

    size_t n = (size_t)1 << log_n;
    if (pow_mod(root, n / 2) != modulus - 1) {
        fputs("ntt_inverse: ROOT is not a primitive N-th root of unity\n", stderr);
        return 2;
    }

    uint64_t *data = malloc(n * sizeof *data);
    uint64_t *powers = malloc(n / 2 * sizeof *powers);
    if (!data || !powers) {
        fputs("ntt_inverse: out of memory\n", stderr);
        return 1;
    }

    for (size_t i = 0; i < n; i++)
        data[i] = seeded_element((uint32_t)seed, i, (unsigned)field_w);
    powers[0] = 1;
    for (size_t j = 1; j < n / 2; j++)
        powers[j] = mul_mod(powers[j - 1], root);

    /* decimation in frequency, natural order in, bit-reversed order out */
    for (size_t length = n; length >= 2; length >>= 1) {
        size_t half = length / 2;
        size_t stride = n / length;
        for (size_t start = 0; start < n; start += length) {
            for (size_t j = 0; j < half; j++) {
                uint64_t upper = data[start + j];
                uint64_t lower = data[start + j + half];
                data[start + j] = add_mod(upper, lower);
                data[start + j + half] = mul_mod(sub_mod(upper, lower), powers[j * stride]);
            }
        }
    }

    FILE *out = fopen(argv[7], "w");
    if (!out) {
        perror(argv[7]);
        return 1;
    }
    uint64_t scale = pow_mod(n % modulus, modulus - 2);
    int digits = (int)((field_w + 3) / 4);
    for (size_t i = 0; i < n; i++) {
        fprintf(out, "%0*" PRIx64 "\n", digits, mul_mod(scale, data[bit_reverse(i, (unsigned)log_n)]));
        scale = mul_mod(scale, coset_gen);
    }
    if (fclose(out) != 0) {
        perror(argv[7]);
        return 1;
    }
    free(powers);
    free(data);
    return 0;
}
