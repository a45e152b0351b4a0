#include <stdint.h>

#define COUNT 256

static uint64_t values[COUNT];
uint64_t sort_result[3];

static uint64_t next_random(uint64_t *state)
{
    *state = *state * 6364136223846793005ull + 1442695040888963407ull;
    return *state >> 17;
}

static void insertion_sort(uint64_t *a, int lo, int hi)
{
    for (int i = lo + 1; i <= hi; i++) {
        uint64_t key = a[i];
        int j = i - 1;
        while (j >= lo && a[j] > key) {
            a[j + 1] = a[j];
            j--;
        }
        a[j + 1] = key;
    }
}

static void quick_sort(uint64_t *a, int lo, int hi)
{
    while (hi - lo > 12) {
        uint64_t pivot = a[lo + (hi - lo) / 2];
        int i = lo;
        int j = hi;
        while (i <= j) {
            while (a[i] < pivot)
                i++;
            while (a[j] > pivot)
                j--;
            if (i <= j) {
                uint64_t t = a[i];
                a[i] = a[j];
                a[j] = t;
                i++;
                j--;
            }
        }
        if (j - lo < hi - i) {
            quick_sort(a, lo, j);
            lo = i;
        } else {
            quick_sort(a, i, hi);
            hi = j;
        }
    }
    insertion_sort(a, lo, hi);
}

int main(void)
{
    uint64_t state = 0x9e3779b97f4a7c15ull;
    uint64_t sum_before = 0;
    for (int i = 0; i < COUNT; i++) {
        values[i] = next_random(&state) % 100000;
        sum_before += values[i];
    }

    quick_sort(values, 0, COUNT - 1);

    uint64_t sum_after = 0;
    uint64_t out_of_order = 0;
    for (int i = 0; i < COUNT; i++) {
        sum_after += values[i];
        if (i > 0 && values[i - 1] > values[i])
            out_of_order++;
    }

    sort_result[0] = sum_before ^ sum_after;
    sort_result[1] = out_of_order;
    sort_result[2] = values[COUNT / 2];
    return 0;
}
