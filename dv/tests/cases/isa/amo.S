# ============================================================================
# amo.S : Every AMO function with signed and unsigned extremes
# ============================================================================

  .section .text.init
  .globl _start
_start:
  la    s0, buf

# ---------------------------------------------------------------- operands
  li    t0, 0x7ffffff0
  sw    t0, 0(s0)
  li    t0, 0x80000010
  sw    t0, 4(s0)
  li    t0, 0x00000005
  sw    t0, 8(s0)
  li    t0, 0xfffffffb
  sw    t0, 12(s0)
  li    t0, 0x0f0f0f0f
  sw    t0, 16(s0)
  sw    zero, 20(s0)
  sw    zero, 24(s0)
  sw    zero, 28(s0)
  sw    zero, 32(s0)
  sw    zero, 36(s0)

# ---------------------------------------------------------------- arithmetic and logic
  li    t1, 0x20
  amoadd.w   a0, t1, (s0)
  li    t1, -1
  addi  t6, s0, 4
  amoadd.w   a1, t1, (t6)
  li    t1, 0x33cc33cc
  addi  t6, s0, 16
  amoxor.w   a2, t1, (t6)
  addi  t6, s0, 16
  amoand.w   a3, t1, (t6)
  addi  t6, s0, 20
  amoor.w    a4, t1, (t6)
  li    t1, 0x5a5a5a5a
  addi  t6, s0, 24
  amoswap.w  a5, t1, (t6)
  lw    a0, 0(s0)
  lw    a1, 4(s0)
  lw    a2, 16(s0)
  lw    a3, 20(s0)
  lw    a4, 24(s0)

# ---------------------------------------------------------------- signed and unsigned bounds
  li    t1, -3
  addi  t6, s0, 8
  amomin.w   a0, t1, (t6)
  addi  t6, s0, 12
  amomax.w   a1, t1, (t6)
  li    t1, 7
  addi  t6, s0, 12
  amominu.w  a2, t1, (t6)
  addi  t6, s0, 8
  amomaxu.w  a3, t1, (t6)
  li    t1, 0x80000000
  addi  t6, s0, 28
  amomin.w   a4, t1, (t6)
  addi  t6, s0, 28
  amomaxu.w  a5, t1, (t6)
  addi  t6, s0, 28
  amomax.w   a6, t1, (t6)
  addi  t6, s0, 28
  amominu.w  a7, t1, (t6)
  lw    a0, 8(s0)
  lw    a1, 12(s0)
  lw    a2, 28(s0)

# ---------------------------------------------------------------- ordering bits and sub-word loads after an AMO
  li    t1, 0x01020304
  addi  t6, s0, 32
  amoswap.w.aq   a0, t1, (t6)
  addi  t6, s0, 32
  amoadd.w.rl    a1, t1, (t6)
  addi  t6, s0, 36
  amoor.w.aqrl   a2, t1, (t6)
  lb    a3, 33(s0)
  lhu   a4, 34(s0)
  sh    t1, 32(s0)
  addi  t6, s0, 32
  amoadd.w   a5, t1, (t6)
  lw    a6, 32(s0)

# ---------------------------------------------------------------- counter in every bank
  mv    s1, s0
  li    t2, 8
count:
  sw    zero, 64(s1)
  li    t1, 3
  addi  t6, s1, 64
  amoadd.w   a0, t1, (t6)
  addi  t6, s1, 64
  amoadd.w   a0, t1, (t6)
  lw    a1, 64(s1)
  addi  s1, s1, 4
  addi  t2, t2, -1
  bnez  t2, count

  j     isa_exit

  .section .bss
  .align 8
  .globl buf
buf:
  .space 256
