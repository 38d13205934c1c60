ENTRY(kernel)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.kernel) *(.text*) }
  . = ALIGN(128);
  __data_start = .;
  .data : { *(.data*) *(.sdata*) *(.rodata*) *(.srodata*) }
  .bss : { *(.bss*) *(.sbss*) *(COMMON) }
  . = ALIGN(128);
  __data_end = .;
  begin_signature = __data_start;
  .spike_dump : { *(.spike_dump) }
  .spike_text 0x8F000000 : { *(.spike_text) }
  .sct_ids 0xFFFFF800 : { *(.sct_ids) }
  .sct_cfg 0 (INFO) : { *(.sct_cfg) }
}
