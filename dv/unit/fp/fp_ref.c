/* ============================================================================
 * fp_ref.c : FP32 reference arithmetic for the unit testbench
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define QNAN 0x7FC00000u

static float to_float(uint32_t bits)
{
    float value;
    memcpy(&value, &bits, sizeof value);
    return value;
}

static uint32_t to_bits(float value)
{
    uint32_t bits;
    memcpy(&bits, &value, sizeof bits);
    return bits;
}

/* Subnormal inputs read as zero with their sign */
static float operand(uint32_t bits)
{
    if (((bits >> 23) & 0xFFu) == 0u) {
        bits &= 0x80000000u;
    }
    return to_float(bits);
}

/* Subnormal results flush to zero with their sign, NaN is canonical */
static uint32_t result(float value)
{
    uint32_t bits = to_bits(value);
    if (isnan(value)) {
        return QNAN;
    }
    if (((bits >> 23) & 0xFFu) == 0u) {
        bits &= 0x80000000u;
    }
    return bits;
}

uint32_t fp_ref_add(uint32_t a, uint32_t b)
{
    volatile float sum = operand(a) + operand(b);
    return result(sum);
}

uint32_t fp_ref_mul(uint32_t a, uint32_t b)
{
    volatile float product = operand(a) * operand(b);
    return result(product);
}

uint32_t fp_ref_fma(uint32_t a, uint32_t b, uint32_t c)
{
    return result(fmaf(operand(a), operand(b), operand(c)));
}

uint32_t fp_ref_recip(uint32_t a)
{
    return result((float)(1.0 / (double)operand(a)));
}

uint32_t fp_ref_sqrt(uint32_t a)
{
    return result(sqrtf(operand(a)));
}

/* Infinities count as 2^128 in the unit */
static double atan_operand(uint32_t bits)
{
    float value = operand(bits);
    if (isinf(value)) {
        return copysign(ldexp(1.0, 128), value);
    }
    return value;
}

double fp_ref_atan2(uint32_t y, uint32_t x)
{
    return atan2(atan_operand(y), atan_operand(x));
}

double fp_ref_log2(uint32_t a)
{
    return log2(fabs((double)operand(a)));
}

double fp_ref_value(uint32_t a)
{
    return (double)to_float(a);
}

/* Round half away from zero into INT_W + FRAC_W bits, saturating */
long long fp_ref_to_fixed(uint32_t a, int int_w, int frac_w, int *overflow)
{
    float value = operand(a);
    long long limit = 1LL << (int_w + frac_w - 1);
    double scaled;
    *overflow = 0;
    if (isnan(value)) {
        *overflow = 1;
        return 0;
    }
    scaled = round(ldexp((double)value, frac_w));
    if (scaled > (double)(limit - 1)) {
        *overflow = 1;
        return limit - 1;
    }
    if (scaled < -(double)limit) {
        *overflow = 1;
        return -limit;
    }
    return (long long)scaled;
}

/* Distance in units in the last place between two results of one sign */
int fp_ulp_distance(uint32_t a, uint32_t b)
{
    long long ia = (a & 0x80000000u) ? -(long long)(a & 0x7FFFFFFFu) : (long long)a;
    long long ib = (b & 0x80000000u) ? -(long long)(b & 0x7FFFFFFFu) : (long long)b;
    long long distance = ia > ib ? ia - ib : ib - ia;
    return distance > 0x7FFFFFFF ? 0x7FFFFFFF : (int)distance;
}

#ifdef __cplusplus
}
#endif
