/*
 * od_fp_test.h: binary32 bit patterns and flag combinations used by the F test programs.
 */
#ifndef OD_FP_TEST_H
#define OD_FP_TEST_H

#define ONE    0x3f800000
#define NONE   0xbf800000
#define TWO    0x40000000
#define THREE  0x40400000
#define HALF   0x3f000000
#define PINF   0x7f800000
#define NINF   0xff800000
#define CNAN   0x7fc00000
#define QNANP  0x7fc12345
#define SNAN   0x7f800001
#define NSNAN  0xff800001
#define MAXF   0x7f7fffff
#define NMAXF  0xff7fffff
#define MINN   0x00800000
#define MINS   0x00000001
#define NMINS  0x80000001
#define MAXS   0x007fffff
#define PZERO  0x00000000
#define NZERO  0x80000000
#define OFNX   (FOF | FNX)
#define UFNX   (FUF | FNX)

#endif /* OD_FP_TEST_H */
