# ============================================================================
# lrsc.S : Load-reserved and store-conditional sequences
# ============================================================================

  .section .text.init
  .globl _start
_start:
  la    s0, buf
  li    t0, 100
  sw    t0, 0(s0)
  sw    zero, 4(s0)
  sw    zero, 8(s0)
  sw    zero, 12(s0)
  sw    zero, 16(s0)

# ---------------------------------------------------------------- success, then a second SC fails
  lr.w  a0, (s0)
  addi  a0, a0, 1
  sc.w  a1, a0, (s0)
  sc.w  a2, a0, (s0)
  lw    a3, 0(s0)

# ---------------------------------------------------------------- SC to another granule fails
  lr.w  a0, (s0)
  li    t1, 0x55
  addi  t6, s0, 16
  sc.w  a1, t1, (t6)
  lw    a2, 16(s0)
  sc.w  a3, t1, (s0)

# ---------------------------------------------------------------- constrained increment loop with ordering bits
  li    s1, 20
inc:
  lr.w.aq    t0, (s0)
  addi       t0, t0, 3
  sc.w.rl    t1, t0, (s0)
  bnez       t1, inc
  addi       s1, s1, -1
  bnez       s1, inc
  lw    a0, 0(s0)

# ---------------------------------------------------------------- LR in every bank, plain loads between
  mv    s2, s0
  li    s1, 8
banks:
  sw    s1, 32(s2)
  addi  t6, s2, 32
  lr.w.aqrl  a0, (t6)
  lw    a1, 32(s2)
  xori  a0, a0, 0x7f
  addi  t6, s2, 32
  sc.w.aqrl  a2, a0, (t6)
  lh    a3, 32(s2)
  addi  s2, s2, 4
  addi  s1, s1, -1
  bnez  s1, banks

# ---------------------------------------------------------------- compare and swap
  li    t2, 0x3a
  sw    t2, 8(s0)
cas:
  addi  t6, s0, 8
  lr.w  t0, (t6)
  bne   t0, t2, cas_done
  li    t3, 0x99
  addi  t6, s0, 8
  sc.w  t4, t3, (t6)
  bnez  t4, cas
cas_done:
  lw    a0, 8(s0)

  j     isa_exit

  .section .bss
  .align 8
  .globl buf
buf:
  .space 128
