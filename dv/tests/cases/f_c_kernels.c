/* f_c_kernels: compiler-generated F code (gcc -O2, -march=rv32imfc_zicsr_zifencei
   -mabi=ilp32f): float arguments and results in FPRs, callee-saved FPRs spilled and restored
   with C.FSWSP/C.FLWSP, constants loaded from .rodata, a FIR filter and a biquad in float with
   fused multiply-adds, square root and division, conversions both ways, fminf/fmaxf/fabsf/
   copysignf. Self-checked where the value is exact by hand (sums of small integers, exact
   products, powers of two, sqrt of perfect squares); every record is checked against the
   model, and the user-level image is compared with QEMU. */

/* main: the FP state on (FS = Initial; a 4-byte no-op in the QEMU user-mode image), fcsr and
   every FPR cleared, then the C code. */
__asm__(
    "  .text\n"
    "  .globl main\n"
    "main:\n"
    "  li t0, 0x2000\n"
#ifdef OD_QEMU_USER
    "  .option push\n"
    "  .option norvc\n"
    "  nop\n"
    "  .option pop\n"
#else
    "  csrs mstatus, t0\n"
#endif
    "  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,"
    "29,30,31\n"
    "  fmv.w.x f\\n, zero\n"
    "  .endr\n"
    "  csrw fcsr, zero\n"
    "  j c_main\n");

typedef unsigned int u32;

static u32 bits(float f) {
  union {
    float f;
    u32 u;
  } v;
  v.f = f;
  return v.u;
}

#define NTAP 8
#define NSAMP 24

static const float taps[NTAP] = {0.5f, -0.25f, 0.125f, 2.0f, 1.0f, -1.0f, 0.75f, 0.0625f};
static float in[NSAMP + NTAP];
static float out[NSAMP];

/* noinline: float arguments and results go through fa0..fa7 */
__attribute__((noinline)) static float fir_one(const float *x, const float *h, int n) {
  float acc = 0.0f;
  for (int k = 0; k < n; ++k) acc = __builtin_fmaf(x[k], h[k], acc);
  return acc;
}

/* a biquad keeps its state in callee-saved FPRs across calls */
__attribute__((noinline)) static float biquad(float x, float b0, float b1, float b2, float a1,
                                              float a2, float *z) {
  float y = b0 * x + z[0];
  z[0] = b1 * x - a1 * y + z[1];
  z[1] = b2 * x - a2 * y;
  return y;
}

__attribute__((noinline)) static float hyp(float a, float b) {
  return __builtin_sqrtf(a * a + b * b);
}

volatile u32 sink;

int c_main(void) {
  /* samples are small integers: every product and sum below is exact */
  for (int i = 0; i < NSAMP + NTAP; ++i) in[i] = (float)((i * 7) % 11 - 5);
  for (int i = 0; i < NSAMP; ++i) out[i] = fir_one(&in[i], taps, NTAP);
  /* out[0] = sum in[k] * taps[k], in = -5, 2, -2, 5, 1, -3, 4, 0:
     -2.5 - 0.5 - 0.25 + 10 + 1 + 3 + 3 + 0 = 13.75 */
  if (bits(out[0]) != 0x415c0000u) return 1;
  /* the FIR by hand in integer arithmetic, in sixteenths (taps x 16 are integers) */
  static const int taps16[NTAP] = {8, -4, 2, 32, 16, -16, 12, 1};
  for (int i = 0; i < NSAMP; ++i) {
    int acc16 = 0;
    for (int k = 0; k < NTAP; ++k) acc16 += ((((i + k) * 7) % 11) - 5) * taps16[k];
    if (out[i] * 16.0f != (float)acc16) return 2;
  }
  /* a biquad with exact coefficients over an impulse */
  float z[2] = {0.0f, 0.0f};
  float y0 = biquad(1.0f, 0.5f, 0.25f, 0.125f, -0.5f, 0.25f, z);
  float y1 = biquad(0.0f, 0.5f, 0.25f, 0.125f, -0.5f, 0.25f, z);
  float y2 = biquad(0.0f, 0.5f, 0.25f, 0.125f, -0.5f, 0.25f, z);
  /* y0 = 0.5; y1 = 0.25 + 0.5 * 0.5 = 0.5; y2 = 0.125 - 0.25 * 0.5 + 0.5 * 0.5 = 0.25 */
  if (bits(y0) != 0x3f000000u || bits(y1) != 0x3f000000u || bits(y2) != 0x3e800000u) return 3;
  /* square roots of perfect squares, a division, conversions */
  if (bits(hyp(3.0f, 4.0f)) != 0x40a00000u) return 4;
  if (bits(hyp(5.0f, 12.0f)) != 0x41500000u) return 5;
  volatile float a = 1.0f;
  volatile float b = 3.0f;
  if (bits(a / b) != 0x3eaaaaabu) return 6;
  volatile int n = -7;
  float fn = (float)n;
  if (bits(fn) != 0xc0e00000u) return 7;
  if ((int)(fn * 0.5f) != -3) return 8; /* -3.5 truncates to -3 */
  volatile unsigned un = 0x80000000u;
  if (bits((float)un) != 0x4f000000u) return 9;
  /* min, max, abs, copysign: bit operations and IEEE 754-2019 minimumNumber */
  volatile float m0 = -0.0f;
  volatile float m1 = 0.0f;
  if (bits(__builtin_fminf(m1, m0)) != 0x80000000u) return 10;
  if (bits(__builtin_fmaxf(m0, m1)) != 0x00000000u) return 11;
  if (bits(__builtin_fabsf(fn)) != 0x40e00000u) return 12;
  if (bits(__builtin_copysignf(2.0f, fn)) != 0xc0000000u) return 13;
  /* a running sum 1 + 2 + ... + 100 = 5050 exactly, compared as float */
  float s = 0.0f;
  for (int i = 1; i <= 100; ++i) s += (float)i;
  if (s != 5050.0f) return 14;
  sink = bits(s);
  return 0;
}
