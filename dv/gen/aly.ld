OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = DEFINED(ram_base) ? ram_base : 0x80000000;
  .text : { *(.text.init) *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x100);
  .data : { *(.data*) *(.rodata*) *(.sdata*) *(.srodata*) *(.bss*) *(.sbss*) }
  .l2data (DEFINED(l2_base) ? l2_base : 0x80080000) : { *(.l2data) }
  .tcm (DEFINED(tcm_base) ? tcm_base : 0x10000000) : { *(.tcm) }
  .tbcfg 0 (INFO) : { *(.tbcfg) }
  /DISCARD/ : { *(.riscv.attributes) *(.comment) }
}
