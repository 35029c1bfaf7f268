# ============================================================================
# misaligned.S : Misaligned loads and stores across words and banks
# ============================================================================

  .section .text.init
  .globl _start
_start:
  la    s0, buf

# ---------------------------------------------------------------- fill 128 bytes
  li    t1, 0
  li    t2, 0x9e3779b9
  li    t4, 128
fill:
  add   t3, s0, t1
  mul   t0, t1, t2
  xori  t0, t0, 0x5a5
  sw    t0, 0(t3)
  addi  t1, t1, 4
  blt   t1, t4, fill

# ---------------------------------------------------------------- loads inside a 64-bit word
  lw    a0, 1(s0)
  lw    a1, 2(s0)
  lw    a2, 3(s0)
  lh    a3, 1(s0)
  lhu   a4, 3(s0)
  lh    a5, 5(s0)

# ---------------------------------------------------------------- loads over a 64-bit boundary
  lw    a0, 5(s0)
  lw    a1, 6(s0)
  lw    a2, 7(s0)
  lh    a3, 7(s0)
  lhu   a4, 15(s0)
  lw    a5, 29(s0)
  lw    a6, 30(s0)
  lw    a7, 31(s0)

# ---------------------------------------------------------------- stores over a word, read back
  li    t0, 0x11223344
  sw    t0, 33(s0)
  lw    a0, 32(s0)
  lw    a1, 36(s0)
  lw    a2, 33(s0)
  li    t0, 0xa55a
  sh    t0, 35(s0)
  lw    a3, 32(s0)
  lhu   a4, 35(s0)

# ---------------------------------------------------------------- stores over a 64-bit boundary
  li    t0, 0xcafef00d
  sw    t0, 45(s0)
  li    t0, 0x0badbeef
  sw    t0, 54(s0)
  li    t0, 0x8001
  sh    t0, 63(s0)
  lw    a0, 40(s0)
  lw    a1, 44(s0)
  lw    a2, 48(s0)
  lw    a3, 52(s0)
  lw    a4, 56(s0)
  lw    a5, 60(s0)
  lw    a6, 64(s0)
  lw    a7, 45(s0)
  lh    t5, 63(s0)

# ---------------------------------------------------------------- overlapping misaligned stores, then loads
  li    t0, 0xdeadbeef
  sw    t0, 71(s0)
  li    t0, 0x1234
  sh    t0, 73(s0)
  li    t0, 0x77
  sb    t0, 70(s0)
  lw    a0, 70(s0)
  lw    a1, 72(s0)
  lw    a2, 69(s0)
  lh    a3, 71(s0)
  lb    a4, 74(s0)

# ---------------------------------------------------------------- a misaligned word in every bank
  li    t1, 0
  li    t4, 8
banks:
  slli  t3, t1, 2
  add   t3, t3, s0
  addi  t6, t1, 0x100
  sw    t6, 83(t3)
  lw    a0, 83(t3)
  lw    a1, 80(t3)
  lh    a2, 85(t3)
  addi  t1, t1, 1
  blt   t1, t4, banks

  j     isa_exit

  .bss
  .align 3
buf:
  .space 128
