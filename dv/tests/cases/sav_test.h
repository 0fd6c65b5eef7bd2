#define TEST_PASS \
  la t0, tohost;  \
  li t1, 1;       \
  sd t1, 0(t0);   \
9:                \
  j 9b

#define TEST_DATA                        \
  .section .tohost, "aw", @progbits;     \
  .balign 64;                            \
  .globl tohost;                         \
tohost:                                  \
  .dword 0;                              \
  .balign 64;                            \
  .globl fromhost;                       \
fromhost:                                \
  .dword 0
