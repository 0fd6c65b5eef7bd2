/* Checksums with short loops and tail calls for the predecoder test. */
static unsigned char buffer[256];

__attribute__((noinline)) static unsigned adler(const unsigned char *data, long length)
{
	unsigned a = 1, b = 0;
	for (long i = 0; i < length; i++) {
		a = (a + data[i]) % 65521;
		b = (b + a) % 65521;
	}
	return (b << 16) | a;
}

__attribute__((noinline)) static unsigned crc(const unsigned char *data, long length)
{
	unsigned value = ~0u;
	while (length--) {
		value ^= *data++;
		for (int bit = 0; bit < 8; bit++)
			value = (value >> 1) ^ (0xedb88320u & -(value & 1));
	}
	return ~value;
}

__attribute__((noinline)) static unsigned pick(int which, long length)
{
	if (which)
		return crc(buffer, length);
	return adler(buffer, length);
}

long main(void)
{
	for (int i = 0; i < 256; i++)
		buffer[i] = (unsigned char)(i * 37 + 11);
	return pick(buffer[5] & 1, 200) + pick(0, 100);
}
