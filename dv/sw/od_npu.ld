/* od_npu.ld: TCM map of the npu-control configuration (od_pkg::OD_CFG_NPU_CONTROL). */
MEMORY
{
  ITCM  (rwx) : ORIGIN = 0x00000000, LENGTH = 64K
  XDTCM (rw)  : ORIGIN = 0x00020000, LENGTH = 64K
  YDTCM (rw)  : ORIGIN = 0x00030000, LENGTH = 64K
}
__stack_size = 0x1000;
INCLUDE od_sections.ld
