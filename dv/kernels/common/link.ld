OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  /* CODE AND SMALL DATA */
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : ALIGN(8) { *(.data .data.* .sdata .sdata.*) }
  __global_pointer$ = ALIGN(8) + 0x800;

  .bss (NOLOAD) : ALIGN(8)
  {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }

  .stack (NOLOAD) : ALIGN(16)
  {
    . += 0x10000;
    __stack_top = .;
  }

  /* KERNEL DATA */
  /* Left uninitialized by crt0 because clearing several MiB would dominate the
     untimed run. Each kernel writes every word it later reads. */
  .kdata 0x80100000 (NOLOAD) : ALIGN(64)
  {
    *(.kdata .kdata.*)
  }

  ASSERT(__stack_top <= 0x80100000, "code, bss and stack must stay below the kernel data")
}
