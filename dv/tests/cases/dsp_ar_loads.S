/* dsp_ar_loads: address-register loads in every addressing mode (POSTM, POSTI, PREM, PREI,
   IDXR, IDXI) and every width and extension; back-to-back post-modify on one pointer; modulo
   addressing with an unaligned base and an odd element count, wrapping forward and backward,
   with a step larger than the distance to the end of the buffer; ARADDI in both directions;
   bit-reversed (FFT-order) walks over 8 words and 16 halfwords, and the pointer value after the
   walk. Expected values follow the update rule upd(a, s) of doc/isa.rst, worked out for the
   pattern buffer below; every pointer is read back with ARRD. */
#include "od_test.h"
  .text
  .globl main
main:
  OD_DSP_INIT
  /* linear modes, every load width */
  la t6, pat + 16
  arwr 1, ARSEL_A, t6
  li t6, 4
  arwr 1, ARSEL_M, t6
  la t6, pat + 0
  arwr 1, ARSEL_B, t6
  li t6, 0
  arwr 1, ARSEL_L, t6
  arlw a0, 1, AM_POSTM, 0
  check_eq a0, 0xcaa5805b, 101
  arlw a0, 1, AM_POSTI, 2
  check_eq a0, 0x5e3914ef, 102
  arlw a0, 1, AM_PREM, 0
  check_eq a0, 0x1af5d0ab, 103
  arlw a0, 1, AM_PREI, -3
  check_eq a0, 0x5e3914ef, 104
  arlw a0, 1, AM_IDXI, 3
  check_eq a0, 0x1af5d0ab, 105
  li t0, -8
  arlw.x a0, 1, t0
  check_eq a0, 0x3611ecc7, 106
  arlh a0, 1, AM_POSTI, -1
  check_eq a0, 0x000014ef, 107
  arlb a0, 1, AM_POSTI, -1
  check_eq a0, 0xffffffa5, 108
  arlbu a0, 1, AM_PREI, 31
  check_eq a0, 0x000000fb, 109
  arlhu a0, 1, AM_IDXI, -4
  check_eq a0, 0x0000f8d3, 110
  arlh a0, 1, AM_PREM, 0
  check_eq a0, 0xffffb48f, 111
  arlb a0, 1, AM_POSTM, 0
  check_eq a0, 0xffffff8f, 112
  arlbu a0, 1, AM_PREI, -32
  check_eq a0, 0x00000083, 113
  arlhu a0, 1, AM_POSTI, 7
  check_eq a0, 0x0000a883, 114
  li t0, 3
  arlb.x a0, 1, t0
  check_eq a0, 0xfffffff8, 115
  arlbu.x a0, 1, t0
  check_eq a0, 0x000000f8, 116
  arlh a0, 1, AM_IDXI, -2
  check_eq a0, 0x00001af5, 117
  arrd a1, 1, ARSEL_A
  la t6, pat + 38
  bne a1, t6, fail
  /* back-to-back post-modify on one pointer (AGU forwarding) */
  la t6, pat + 0
  arwr 2, ARSEL_A, t6
  li t6, 4
  arwr 2, ARSEL_M, t6
  la t6, pat + 0
  arwr 2, ARSEL_B, t6
  li t6, 0
  arwr 2, ARSEL_L, t6
  arlw a2, 2, AM_POSTM, 0
  check_eq a2, 0x7a55300b, 119
  arlw a3, 2, AM_POSTM, 0
  check_eq a3, 0x0ee9c49f, 120
  arlw a4, 2, AM_POSTM, 0
  check_eq a4, 0xa27d5833, 121
  arlw a5, 2, AM_POSTM, 0
  check_eq a5, 0x3611ecc7, 122
  arrd a1, 2, ARSEL_A
  la t6, pat + 16
  bne a1, t6, fail
  /* modulo, halfwords, unaligned base (pat+2), odd element count (l = 14 = 7 halfwords),
     forward wrap */
  la t6, pat + 12
  arwr 3, ARSEL_A, t6
  li t6, 2
  arwr 3, ARSEL_M, t6
  la t6, pat + 2
  arwr 3, ARSEL_B, t6
  li t6, 14
  arwr 3, ARSEL_L, t6
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x0000ecc7, 124
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x00003611, 125
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x00007a55, 126
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x0000c49f, 127
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x00000ee9, 128
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x00005833, 129
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x0000a27d, 130
  arlhu a0, 3, AM_POSTM, 0
  check_eq a0, 0x0000ecc7, 131
  arrd a1, 3, ARSEL_A
  la t6, pat + 14
  bne a1, t6, fail
  /* modulo, backward wrap with step -4 */
  la t6, pat + 4
  arwr 3, ARSEL_A, t6
  li t6, -4
  arwr 3, ARSEL_M, t6
  la t6, pat + 2
  arwr 3, ARSEL_B, t6
  li t6, 14
  arwr 3, ARSEL_L, t6
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0xffffc49f, 133
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0x00003611, 134
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0xffffa27d, 135
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0x00000ee9, 136
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0x00007a55, 137
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0xffffecc7, 138
  arlh a0, 3, AM_POSTM, 0
  check_eq a0, 0x00005833, 139
  arrd a1, 3, ARSEL_A
  la t6, pat + 4
  bne a1, t6, fail
  /* modulo, bytes, base pat+3, length 7, step 3 with POSTI, then PREI backwards */
  la t6, pat + 8
  arwr 4, ARSEL_A, t6
  li t6, 0
  arwr 4, ARSEL_M, t6
  la t6, pat + 3
  arwr 4, ARSEL_B, t6
  li t6, 7
  arwr 4, ARSEL_L, t6
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x00000033, 141
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x0000009f, 142
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x0000000e, 143
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x0000007a, 144
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x000000e9, 145
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x00000058, 146
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x000000c4, 147
  arlbu a0, 4, AM_POSTI, 3
  check_eq a0, 0x00000033, 148
  arlbu a0, 4, AM_PREI, -2
  check_eq a0, 0x00000058, 149
  arlbu a0, 4, AM_PREI, -2
  check_eq a0, 0x0000000e, 150
  arlbu a0, 4, AM_PREI, -2
  check_eq a0, 0x000000c4, 151
  arlbu a0, 4, AM_PREI, -2
  check_eq a0, 0x0000007a, 152
  arlbu a0, 4, AM_PREI, -2
  check_eq a0, 0x00000033, 153
  arrd a1, 4, ARSEL_A
  la t6, pat + 8
  bne a1, t6, fail
  /* modulo, words with PREM; a step larger than the distance to the end */
  la t6, pat + 16
  arwr 6, ARSEL_A, t6
  li t6, 8
  arwr 6, ARSEL_M, t6
  la t6, pat + 8
  arwr 6, ARSEL_B, t6
  li t6, 12
  arwr 6, ARSEL_L, t6
  arlw a0, 6, AM_PREM, 0
  check_eq a0, 0x3611ecc7, 155
  arlw a0, 6, AM_PREM, 0
  check_eq a0, 0xa27d5833, 156
  arlw a0, 6, AM_PREM, 0
  check_eq a0, 0xcaa5805b, 157
  arlw a0, 6, AM_PREM, 0
  check_eq a0, 0x3611ecc7, 158
  arrd a1, 6, ARSEL_A
  la t6, pat + 12
  bne a1, t6, fail
  /* ARADDI: linear and modulo, both directions */
  la t6, pat + 40
  arwr 7, ARSEL_A, t6
  li t6, 0
  arwr 7, ARSEL_M, t6
  la t6, pat + 32
  arwr 7, ARSEL_B, t6
  li t6, 20
  arwr 7, ARSEL_L, t6
  araddi 7, 7
  arrd a1, 7, ARSEL_A
  la t6, pat + 47
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x000000d6, 161
  araddi 7, 7
  arrd a1, 7, ARSEL_A
  la t6, pat + 34
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x000000f5, 163
  araddi 7, 7
  arrd a1, 7, ARSEL_A
  la t6, pat + 41
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x000000f8, 165
  araddi 7, -11
  arrd a1, 7, ARSEL_A
  la t6, pat + 50
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x00000045, 167
  araddi 7, -11
  arrd a1, 7, ARSEL_A
  la t6, pat + 39
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x000000ae, 169
  araddi 7, 3
  arrd a1, 7, ARSEL_A
  la t6, pat + 42
  bne a1, t6, fail
  arlbu a0, 7, AM_IDXI, 0
  check_eq a0, 0x0000001d, 171
  /* bit-reversed: 8 words (FFT order), step N/2 * 4 = 16 */
  li t0, 0x20
  csrw CSR_ODARMODE, t0
  la t6, pat + 0
  arwr 5, ARSEL_A, t6
  li t6, 16
  arwr 5, ARSEL_M, t6
  la t6, pat + 0
  arwr 5, ARSEL_B, t6
  li t6, 0
  arwr 5, ARSEL_L, t6
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0x7a55300b, 172
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0xcaa5805b, 173
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0xa27d5833, 174
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0xf2cda883, 175
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0x0ee9c49f, 176
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0x5e3914ef, 177
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0x3611ecc7, 178
  arlw a0, 5, AM_POSTM, 0
  check_eq a0, 0x86613c17, 179
  arrd a1, 5, ARSEL_A
  la t6, pat + 2
  bne a1, t6, fail
  /* bit-reversed: 16 halfwords, step 8 * 2 = 16 */
  la t6, pat + 64
  arwr 5, ARSEL_A, t6
  li t6, 16
  arwr 5, ARSEL_M, t6
  la t6, pat + 0
  arwr 5, ARSEL_B, t6
  li t6, 0
  arwr 5, ARSEL_L, t6
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000704b, 181
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000c09b, 182
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00009873, 183
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000e8c3, 184
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x000004df, 185
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000542f, 186
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00002c07, 187
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00007c57, 188
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000ba95, 189
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00000ae5, 190
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000e2bd, 191
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000320d, 192
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00004e29, 193
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00009e79, 194
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x00007651, 195
  arlhu a0, 5, AM_POSTM, 0
  check_eq a0, 0x0000c6a1, 196
  arrd a1, 5, ARSEL_A
  la t6, pat + 65
  bne a1, t6, fail
  csrw CSR_ODARMODE, zero
  OD_PASS
fail:
  OD_FAIL(999)

  .data
  .balign 128
pat:
  .byte 0x0b, 0x30, 0x55, 0x7a, 0x9f, 0xc4, 0xe9, 0x0e
  .byte 0x33, 0x58, 0x7d, 0xa2, 0xc7, 0xec, 0x11, 0x36
  .byte 0x5b, 0x80, 0xa5, 0xca, 0xef, 0x14, 0x39, 0x5e
  .byte 0x83, 0xa8, 0xcd, 0xf2, 0x17, 0x3c, 0x61, 0x86
  .byte 0xab, 0xd0, 0xf5, 0x1a, 0x3f, 0x64, 0x89, 0xae
  .byte 0xd3, 0xf8, 0x1d, 0x42, 0x67, 0x8c, 0xb1, 0xd6
  .byte 0xfb, 0x20, 0x45, 0x6a, 0x8f, 0xb4, 0xd9, 0xfe
  .byte 0x23, 0x48, 0x6d, 0x92, 0xb7, 0xdc, 0x01, 0x26
  .byte 0x4b, 0x70, 0x95, 0xba, 0xdf, 0x04, 0x29, 0x4e
  .byte 0x73, 0x98, 0xbd, 0xe2, 0x07, 0x2c, 0x51, 0x76
  .byte 0x9b, 0xc0, 0xe5, 0x0a, 0x2f, 0x54, 0x79, 0x9e
  .byte 0xc3, 0xe8, 0x0d, 0x32, 0x57, 0x7c, 0xa1, 0xc6
  .byte 0xeb, 0x10, 0x35, 0x5a, 0x7f, 0xa4, 0xc9, 0xee
  .byte 0x13, 0x38, 0x5d, 0x82, 0xa7, 0xcc, 0xf1, 0x16
  .byte 0x3b, 0x60, 0x85, 0xaa, 0xcf, 0xf4, 0x19, 0x3e
  .byte 0x63, 0x88, 0xad, 0xd2, 0xf7, 0x1c, 0x41, 0x66
