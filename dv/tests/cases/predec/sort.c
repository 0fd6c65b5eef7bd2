/* Sorting, table dispatch and recursion for the predecoder test. */
typedef int (*compare_fn)(long, long);
typedef long (*step_fn)(long);

static long values[64];

static int ascending(long a, long b) { return a < b ? -1 : (a > b); }

static int descending(long a, long b) { return ascending(b, a); }

static void swap(long *a, long *b)
{
	long t = *a;
	*a = *b;
	*b = t;
}

static void quick_sort(long *first, long count, compare_fn compare)
{
	while (count > 1) {
		long pivot = first[count / 2];
		long low = 0;
		long high = count - 1;
		while (low <= high) {
			while (compare(first[low], pivot) < 0)
				low++;
			while (compare(first[high], pivot) > 0)
				high--;
			if (low <= high)
				swap(&first[low++], &first[high--]);
		}
		if (high + 1 < count - low) {
			quick_sort(first, high + 1, compare);
			first += low;
			count -= low;
		} else {
			quick_sort(first + low, count - low, compare);
			count = high + 1;
		}
	}
}

static long step_add(long x) { return x + 7; }
static long step_mul(long x) { return x * 3; }
static long step_xor(long x) { return x ^ 0x55; }
static long step_neg(long x) { return -x; }

static step_fn steps[] = {step_add, step_mul, step_xor, step_neg};

__attribute__((noinline)) static long dispatch(long op, long x)
{
	switch (op & 7) {
	case 0:
		return x + 1;
	case 1:
		return x << 2;
	case 2:
		return x - 9;
	case 3:
		return x * x;
	case 4:
		return ~x;
	case 5:
		return x >> 1;
	case 6:
		return x | 3;
	default:
		return 0;
	}
}

__attribute__((noinline)) static long fib(long n)
{
	return n < 2 ? n : fib(n - 1) + fib(n - 2);
}

long main(void)
{
	long seed = 12345;
	for (int i = 0; i < 64; i++) {
		seed = seed * 1103515245 + 12345;
		values[i] = steps[i & 3](seed >> 8);
		values[i] += dispatch(i, seed);
	}
	quick_sort(values, 64, (values[0] & 1) ? ascending : descending);
	return values[3] + fib(values[0] & 15);
}
