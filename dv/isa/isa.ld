/* ============================================================================
 * isa.ld : Layout of instruction-set reference programs
 * ============================================================================
 */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* Code and the exit mailbox sit below the data area. Data is placed where
 * the trace converter maps it into the TCM window. */
SECTIONS
{
  . = 0x80000000;
  .text   : { *(.text.init) *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = 0x80010000;
  .bss    : { *(.bss*) }
}
