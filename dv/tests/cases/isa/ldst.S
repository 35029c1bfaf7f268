# ============================================================================
# ldst.S : Loads and stores of every width and sign
# ============================================================================

  .section .text.init
  .globl _start
_start:
  la    s0, buf

# ---------------------------------------------------------------- fill 260 bytes
  li    t0, 0x8765fedc
  sw    t0, 0(s0)
  li    t0, 0x01807f80
  sw    t0, 4(s0)
  li    t0, 0xffff0000
  sw    t0, 8(s0)
  li    t0, 0x0000ffff
  sw    t0, 12(s0)
  li    t1, 16
  li    t2, 0x9e3779b9
fill:
  add   t3, s0, t1
  mul   t0, t1, t2
  sw    t0, 0(t3)
  addi  t1, t1, 4
  li    t4, 260
  blt   t1, t4, fill

# ---------------------------------------------------------------- every width at every offset
  lb    a0, 0(s0)
  lb    a1, 1(s0)
  lb    a2, 2(s0)
  lb    a3, 3(s0)
  lbu   a0, 4(s0)
  lbu   a1, 5(s0)
  lbu   a2, 6(s0)
  lbu   a3, 7(s0)
  lh    a0, 0(s0)
  lh    a1, 2(s0)
  lh    a2, 4(s0)
  lh    a3, 6(s0)
  lhu   a0, 8(s0)
  lhu   a1, 10(s0)
  lhu   a2, 12(s0)
  lhu   a3, 14(s0)
  lw    a0, 8(s0)
  lw    a1, 12(s0)

# ---------------------------------------------------------------- narrow stores under wider loads
  li    t0, 0xa5
  sb    t0, 17(s0)
  li    t0, 0x7e
  sb    t0, 18(s0)
  li    t0, 0x8001
  sh    t0, 20(s0)
  lw    a0, 16(s0)
  lh    a1, 16(s0)
  lh    a2, 18(s0)
  lw    a3, 20(s0)
  lbu   a4, 21(s0)
  lb    a5, 21(s0)

# ---------------------------------------------------------------- two stores of different widths under one load
  li    t0, 0x11223344
  sw    t0, 24(s0)
  li    t0, 0xbeef
  sh    t0, 26(s0)
  li    t0, 0xcc
  sb    t0, 25(s0)
  lh    a0, 24(s0)
  lh    a1, 26(s0)
  lw    a2, 24(s0)

# ---------------------------------------------------------------- one word in each bank
  mv    s1, s0
  li    t1, 8
banks:
  sw    t1, 32(s1)
  lw    a0, 32(s1)
  sh    t1, 34(s1)
  lh    a1, 32(s1)
  addi  s1, s1, 4
  addi  t1, t1, -1
  bnez  t1, banks

# ---------------------------------------------------------------- pseudo-random aligned traffic over 256 bytes
  li    s2, 200
  li    s3, 12345
mix:
  li    t2, 1103515245
  mul   s3, s3, t2
  addi  s3, s3, 1234
  srli  t3, s3, 8
  andi  t3, t3, 0xfc
  add   t4, s0, t3
  srli  t5, s3, 20
  andi  t5, t5, 7
  li    t6, 1
  beq   t5, zero, do_sw
  beq   t5, t6, do_sh
  li    t6, 2
  beq   t5, t6, do_sb
  li    t6, 3
  beq   t5, t6, do_lh
  li    t6, 4
  beq   t5, t6, do_lbu
  li    t6, 5
  beq   t5, t6, do_lhu
  li    t6, 6
  beq   t5, t6, do_lb
  lw    a0, 0(t4)
  j     next
do_sw:
  sw    s3, 0(t4)
  j     next
do_sh:
  sh    s3, 2(t4)
  j     next
do_sb:
  sb    s3, 3(t4)
  j     next
do_lh:
  lh    a0, 2(t4)
  j     next
do_lbu:
  lbu   a0, 1(t4)
  j     next
do_lhu:
  lhu   a0, 0(t4)
  j     next
do_lb:
  lb    a0, 3(t4)
next:
  addi  s2, s2, -1
  bnez  s2, mix

  j     isa_exit

  .section .bss
  .align 8
  .globl buf
buf:
  .space 512
