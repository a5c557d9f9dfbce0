/*
 * od_dbg_regs.h: register map of the Omaha-DSP APB debug port as debugger software sees it
 * (offsets from the base at which the SoC maps the APB slave, 32-bit registers, word aligned).
 * The normative description is the debug unit page (doc/debug.rst, Register map); the hardware
 * constants are in rtl/debug/od_dbg_pkg.sv. The macros carry no type suffix, so assembly and
 * debugger scripts can use them too.
 */
#ifndef OD_DBG_REGS_H
#define OD_DBG_REGS_H

/* Debug-domain registers */
#define OD_DBG_ID             0x0000 /* R: [31:24] 0xD5, [23:20] version, [19:16] log2 LB ways,
                                        [15:8] LB lines, [7:4] watchpoints, [3:0] breakpoints */
#define OD_DBG_STATUS         0x0004 /* R */
#define OD_DBG_CMD            0x0008 /* W: at most one of HALT, RESUME, STEP per write */
#define OD_DBG_CTRL           0x000C /* RW */
#define OD_DBG_CAUSE          0x0010 /* R: [2:0] cause, [9:8] breakpoint/watchpoint index */
#define OD_DBG_ERR            0x0014 /* R: [2:0] code of the last failed access; W: clear */
#define OD_DBG_MEM_ADDR       0x0020 /* RW: byte address of the next memory access */
#define OD_DBG_MEM_CTRL       0x0024 /* RW: [1:0] size (log2 bytes), [4] auto-increment */
#define OD_DBG_MEM_DATA       0x0028 /* RW: a read or write performs the memory access */

/* Breakpoints and watchpoints: n < 4 (npu-control) or 2 (sensor-hub); n < 2 or 1 */
#define OD_DBG_BP_ADDR(n)     (0x0100 + 4 * (n))  /* [31:1] address, [0] enable */
#define OD_DBG_WP_ADDR(n)     (0x0200 + 16 * (n)) /* watched address */
#define OD_DBG_WP_MASK(n)     (0x0204 + 16 * (n)) /* 1: address bit excluded from the compare */
#define OD_DBG_WP_CTRL(n)     (0x0208 + 16 * (n)) /* [0] load, [1] store */

/* Register windows of a halted core */
#define OD_DBG_GPR(n)         (0x1000 + 4 * (n))  /* x[n]; x0 reads 0 */
#define OD_DBG_FPR(n)         (0x1080 + 4 * (n))  /* f[n] */
#define OD_DBG_DPC            0x1100              /* PC of the next instruction */
#define OD_DBG_CSR(n)         (0x4000 + 4 * (n))  /* CSR n with machine privilege */

/* Loop-buffer inspection (i < loop-buffer lines; set i mod sets, way i / sets) */
#define OD_DBG_LB_TAG(i)      (0x2000 + 16 * (i)) /* {line address [31:3], L, E, V} */
#define OD_DBG_LB_LO(i)       (0x2004 + 16 * (i)) /* line data [31:0] */
#define OD_DBG_LB_HI(i)       (0x2008 + 16 * (i)) /* line data [63:32] */

/* Instruction cache inspection (instruction cache page, Debug): reads change no cache state */
#define OD_DBG_IC_SEL         0x3400 /* [0] way, [2:1] fetch line, [15:4] set */
#define OD_DBG_IC_TAG         0x3404 /* [31:5] line, [4] tag parity, [3] parity error,
                                        [2] locked, [1] lru, [0] valid */
#define OD_DBG_IC_DLO         0x3408 /* data [31:0] of the selected fetch line */
#define OD_DBG_IC_DHI         0x340C /* data [63:32] */
#define OD_DBG_IC_DPAR        0x3410 /* [1:0] stored parity, [3:2] parity errors */
#define OD_DBG_IC_INFO        0x3414 /* ICINFO */

/* STATUS bits */
#define OD_DBG_STATUS_HALTED      (1u << 0)
#define OD_DBG_STATUS_HALT_REQ    (1u << 1)
#define OD_DBG_STATUS_CORE_RESET  (1u << 2) /* sticky until CMD.CLR_RESET */
#define OD_DBG_STATUS_IN_RESET    (1u << 3)

/* CMD bits */
#define OD_DBG_CMD_HALT           (1u << 0)
#define OD_DBG_CMD_RESUME         (1u << 1)
#define OD_DBG_CMD_STEP           (1u << 2)
#define OD_DBG_CMD_CLR_RESET      (1u << 3)

/* CTRL bits */
#define OD_DBG_CTRL_HALT_ON_RESET (1u << 0)
#define OD_DBG_CTRL_EBREAK_HALT   (1u << 1) /* an EBREAK halts instead of trapping */

/* MEM_CTRL fields */
#define OD_DBG_MEM_SIZE_BYTE      0u
#define OD_DBG_MEM_SIZE_HALF      1u
#define OD_DBG_MEM_SIZE_WORD      2u
#define OD_DBG_MEM_AUTOINC        (1u << 4)

/* WP_CTRL bits */
#define OD_DBG_WP_LOAD            (1u << 0)
#define OD_DBG_WP_STORE           (1u << 1)

/* LB[i].TAG bits */
#define OD_DBG_LB_V               (1u << 0)
#define OD_DBG_LB_E               (1u << 1)
#define OD_DBG_LB_L               (1u << 2)

/* CAUSE[2:0] */
#define OD_DBG_CAUSE_NONE         0u
#define OD_DBG_CAUSE_HALT         1u
#define OD_DBG_CAUSE_STEP         2u
#define OD_DBG_CAUSE_BP           3u
#define OD_DBG_CAUSE_WP           4u
#define OD_DBG_CAUSE_RESET        5u
#define OD_DBG_CAUSE_EBREAK       6u

/* ERR[2:0]; any code but NONE ended the access with PSLVERR */
#define OD_DBG_ERR_NONE           0u
#define OD_DBG_ERR_NOT_HALTED     1u
#define OD_DBG_ERR_ILLEGAL        2u
#define OD_DBG_ERR_ACCESS         3u
#define OD_DBG_ERR_RESET          4u
#define OD_DBG_ERR_DECODE         5u
#define OD_DBG_ERR_ALIGN          6u

/* Instruction trace registers: OD_TR* of od_dsp_regs.h at 0x3800 + (offset - 0x3300) */
#define OD_DBG_TRACE(off)     (0x3800 + ((off) - 0x3300))

#endif /* OD_DBG_REGS_H */
