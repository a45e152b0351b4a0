#include <stdint.h>

#define ROUNDS 300

uint64_t move_calls_result[6];
double move_calls_fresult[3];

// Callees that are never inlined, so every call moves its arguments into
// a0 to a3 (fa0 to fa2) and its result out of a0 (fa0).
__attribute__((noinline)) static uint64_t mix3(uint64_t a, uint64_t b, uint64_t c)
{
    return (a ^ (b << 3)) + c;
}

__attribute__((noinline)) static uint64_t pick4(uint64_t a, uint64_t b, uint64_t c, uint64_t d)
{
    return (a - b) + (c ^ (d >> 1));
}

__attribute__((noinline)) static uint64_t pass_on(uint64_t a, uint64_t b)
{
    return mix3(b, a, b) + pick4(a, b, a, b);
}

__attribute__((noinline)) static double blend3(double x, double y, double z)
{
    return x * 0.5 + y - z * 0.25;
}

__attribute__((noinline)) static double scale2(double x, double y)
{
    return x * 0.75 + y * 0.125;
}

__attribute__((noinline)) static void order2(uint64_t *low, uint64_t *high)
{
    uint64_t a = *low;
    uint64_t b = *high;
    if (a > b) {
        uint64_t t = a;
        a = b;
        b = t;
    }
    *low = a;
    *high = b;
}

int main(void)
{
    uint64_t a = 3, b = 5, c = 7, d = 11, e = 13;
    double x = 1.5, y = 2.25, z = -0.5;
    uint64_t low = 17, high = 4;

    for (int round = 0; round < ROUNDS; round++) {
        // Argument moves, with the operands permuted from call to call
        uint64_t t = mix3(b, c, a);
        uint64_t u = pick4(d, a, t, c);
        uint64_t v = pass_on(u, e);

        // Register rotation and a conditional swap
        a = b;
        b = c;
        c = d;
        d = (t ^ u) & 0xffff;
        e = v & 0xfff;
        if (t & 1) {
            uint64_t s = a;
            a = c;
            c = s;
        }

        // FP argument moves and rotation
        double w = blend3(y, z, x);
        double q = scale2(w, x);
        x = y;
        y = z;
        z = q;
        if (w > 64.0 || w < -64.0) {
            double r = x;
            x = z * 0.125;
            z = r;
        }

        // Swaps through memory and back into registers
        low += a;
        high += e;
        order2(&low, &high);
        high &= 0xfffff;
        low &= 0xffff;
    }

    move_calls_result[0] = a;
    move_calls_result[1] = b;
    move_calls_result[2] = c;
    move_calls_result[3] = d ^ e;
    move_calls_result[4] = low;
    move_calls_result[5] = high;
    move_calls_fresult[0] = x;
    move_calls_fresult[1] = y;
    move_calls_fresult[2] = z;
    return 0;
}
