#include <stdint.h>

#define LENGTH 128

static double vector_a[LENGTH];
static double vector_b[LENGTH];
static double matrix_a[4][4];
static double matrix_b[4][4];
static double matrix_c[4][4];
double dkernel_result[8];
int64_t dkernel_ints[6];

static inline double sqrt_d(double x)
{
    double y;
    __asm__("fsqrt.d %0, %1" : "=f"(y) : "f"(x));
    return y;
}

static inline double min_d(double x, double y)
{
    double z;
    __asm__("fmin.d %0, %1, %2" : "=f"(z) : "f"(x), "f"(y));
    return z;
}

static inline double max_d(double x, double y)
{
    double z;
    __asm__("fmax.d %0, %1, %2" : "=f"(z) : "f"(x), "f"(y));
    return z;
}

static inline double fnmsub_d(double x, double y, double z)
{
    double w;
    __asm__("fnmsub.d %0, %1, %2, %3" : "=f"(w) : "f"(x), "f"(y), "f"(z));
    return w;
}

static inline double fnmadd_d(double x, double y, double z)
{
    double w;
    __asm__("fnmadd.d %0, %1, %2, %3" : "=f"(w) : "f"(x), "f"(y), "f"(z));
    return w;
}

static inline double fmsub_d(double x, double y, double z)
{
    double w;
    __asm__("fmsub.d %0, %1, %2, %3" : "=f"(w) : "f"(x), "f"(y), "f"(z));
    return w;
}

static void fill(void)
{
    int64_t seed = 12345;
    for (int i = 0; i < LENGTH; i++) {
        seed = (seed * 1103515245 + 12345) & 0x7fffffff;
        vector_a[i] = (double)(seed % 2001 - 1000) / 64.0;
        vector_b[i] = (double)(int32_t)(seed >> 8) / 1048576.0;
    }
    for (int r = 0; r < 4; r++) {
        for (int c = 0; c < 4; c++) {
            matrix_a[r][c] = (double)(r * 4 + c + 1) * 0.25;
            matrix_b[r][c] = (double)(c - r) * 1.5 + 0.125;
        }
    }
}

static double dot(const double *x, const double *y, int count)
{
    double sum = 0.0;
    for (int i = 0; i < count; i++)
        sum = __builtin_fma(x[i], y[i], sum);
    return sum;
}

static void matmul4(double c[4][4], const double a[4][4], const double b[4][4])
{
    for (int r = 0; r < 4; r++) {
        for (int k = 0; k < 4; k++) {
            double sum = a[r][0] * b[0][k];
            sum = __builtin_fma(a[r][1], b[1][k], sum);
            sum = __builtin_fma(a[r][2], b[2][k], sum);
            sum = __builtin_fma(a[r][3], b[3][k], sum);
            c[r][k] = sum;
        }
    }
}

int main(void)
{
    fill();

    double d = dot(vector_a, vector_b, LENGTH);
    double norm = sqrt_d(dot(vector_a, vector_a, LENGTH));

    for (int round = 0; round < 8; round++) {
        matmul4(matrix_c, matrix_a, matrix_b);
        for (int r = 0; r < 4; r++) {
            for (int c = 0; c < 4; c++) {
                double v = matrix_c[r][c] / 7.0 - 0.5;
                matrix_a[r][c] = min_d(max_d(v, -100.0), 100.0);
            }
        }
    }

    double low = vector_a[0];
    double high = vector_a[0];
    int64_t negatives = 0;
    int64_t equal = 0;
    for (int i = 1; i < LENGTH; i++) {
        low = min_d(low, vector_a[i]);
        high = max_d(high, vector_a[i]);
        if (vector_a[i] < 0.0)
            negatives++;
        if (vector_a[i] == vector_a[i - 1])
            equal++;
        if (vector_a[i] <= vector_b[i])
            vector_b[i] = -vector_b[i];
    }

    double magnitude = __builtin_fabs(d) + __builtin_copysign(1.0, low);
    double fused = fnmsub_d(d, norm, magnitude) + fnmadd_d(low, high, 1.0) + fmsub_d(high, 2.0, low);
    double root = sqrt_d(__builtin_fabs(fused) + 1.0);

    union {
        double d;
        uint64_t u;
    } bits = {.d = root};

    dkernel_result[0] = d;
    dkernel_result[1] = norm;
    dkernel_result[2] = matrix_a[1][2];
    dkernel_result[3] = fused;
    dkernel_result[4] = root;
    dkernel_result[5] = dot(vector_a, vector_b, LENGTH);
    dkernel_result[6] = (double)(bits.u * 3u);
    dkernel_result[7] = (double)(uint32_t)negatives;

    dkernel_ints[0] = (int64_t)fused;
    dkernel_ints[1] = (int64_t)(uint64_t)__builtin_fabs(d * 1000.0);
    dkernel_ints[2] = (int32_t)(norm * 3.0);
    dkernel_ints[3] = (uint32_t)(root * 1e6);
    dkernel_ints[4] = negatives + equal;
    dkernel_ints[5] = (int64_t)bits.u;
    return 0;
}
