/*
 * od_sections.ld: section placement for Omaha-DSP test programs, included by od_npu.ld and
 * od_sensor.ld after they define the MEMORY regions ITCM, XDTCM, YDTCM and __stack_size.
 *
 *   ITCM  : .text (crt0 first, at the boot address), .rodata, .idata (writable data in ITCM)
 *   XDTCM : .tohost (tohost and result words), .data, .bss, stack at the top of the region
 *   YDTCM : .ydata, .ybss
 *
 * Data is not copied at start-up: the test bench loads every section into the memories
 * directly (program image), and crt0 clears .bss and .ybss.
 */
OUTPUT_ARCH(riscv)
ENTRY(_start)

__itcm_base  = ORIGIN(ITCM);
__itcm_end   = ORIGIN(ITCM) + LENGTH(ITCM);
__xdtcm_base = ORIGIN(XDTCM);
__xdtcm_end  = ORIGIN(XDTCM) + LENGTH(XDTCM);
__ydtcm_base = ORIGIN(YDTCM);
__ydtcm_end  = ORIGIN(YDTCM) + LENGTH(YDTCM);
__stack_top  = __xdtcm_end;

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ITCM

  .rodata : ALIGN(8) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ITCM

  .idata : ALIGN(8) {
    *(.idata .idata.*)
  } > ITCM

  .tohost : ALIGN(8) {
    KEEP(*(.tohost))
  } > XDTCM

  .data : ALIGN(8) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > XDTCM

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > XDTCM

  .stack (__xdtcm_end - __stack_size) (NOLOAD) : {
    __stack_bottom = .;
    . += __stack_size;
  } > XDTCM

  .ydata : ALIGN(8) {
    *(.ydata .ydata.*)
  } > YDTCM

  .ybss (NOLOAD) : ALIGN(8) {
    __ybss_start = .;
    *(.ybss .ybss.*)
    . = ALIGN(8);
    __ybss_end = .;
  } > YDTCM

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
  }
}

ASSERT(__bss_end <= __stack_bottom, "X DTCM data and bss overlap the stack")
