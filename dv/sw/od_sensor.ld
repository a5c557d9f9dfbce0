/* od_sensor.ld: TCM map of the sensor-hub configuration (od_pkg::OD_CFG_SENSOR_HUB). */
MEMORY
{
  ITCM  (rwx) : ORIGIN = 0x00000000, LENGTH = 8K
  XDTCM (rw)  : ORIGIN = 0x00020000, LENGTH = 4K
  YDTCM (rw)  : ORIGIN = 0x00030000, LENGTH = 4K
}
__stack_size = 0x200;
INCLUDE od_sections.ld
