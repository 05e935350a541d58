OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  . = ALIGN(0x1000);
  .text : { *(.text.probe) *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .rodata : { *(.rodata*) *(.srodata*) }
  .data : { *(.data*) *(.sdata*) }
  . = ALIGN(0x1000);
  .probe : { *(.probe) }
  .bss : { *(.sbss*) *(.bss*) *(COMMON) }
  . = ALIGN(0x10000);
  .pagetables (NOLOAD) : { pt_pool = .; . += 0x40000; pt_pool_end = .; }
  . = ALIGN(0x10000);
  .stack (NOLOAD) : { . += 0x10000; stack_top = .; }
  . = ALIGN(0x400000);
  .scratch (NOLOAD) : { scratch = .; . += 0x800000; scratch_end = .; }
}
