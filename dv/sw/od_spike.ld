/*
 * od_spike.ld: the npu-control program as dv-spike links it for Spike: od_npu.ld unchanged
 * (every section of the program at the address of the design's image), plus the boot code
 * and page table of od_spike_boot.S in a region of their own at physical 0x9000_0000, above
 * Spike's memory base. The make rule moves the load addresses of the program's sections to
 * 0x8000_0000 + address afterwards (objcopy) and checks that the program image is the design's.
 */
INCLUDE od_npu.ld

MEMORY
{
  SPIKEBOOT (rwx) : ORIGIN = 0x90000000, LENGTH = 16K
}

SECTIONS
{
  .spikeboot : {
    KEEP(*(.spikeboot))
    KEEP(*(.spikeboot.pt))
  } > SPIKEBOOT
}
