/*
 * od_ss.h: the shadow-stack spill and fill handlers (sw/od_ss_handlers.S).
 *
 * An interrupt entry that finds the hardware shadow stack full takes the overflow exception
 * (mcause 24, mtval the refused ID, mepc the interrupt point); an interrupt MRET with no
 * hardware entry left and at least one spilled entry takes the underflow exception (mcause 25,
 * mepc the MRET). od_ss_spill moves the oldest hardware entry (21 words through odssidx and
 * odssdata) to a software stack and issues SPILL; od_ss_fill moves the most recently spilled
 * entry back through the staging entry and issues FILL. Both return with MRET (EXC is set, so it
 * is an exception return): the interrupt is taken again, or the MRET executes again and pops.
 *
 * od_ss_trap_vector is an exception entry for mtvec that dispatches causes 24 and 25 to them
 * and every other exception to od_trap_other (a weak symbol; the default waits forever), with
 * all registers as at the exception. The handlers use 16 bytes below sp (the interrupted code's
 * stack) and od_ss_sw_area, a software stack of OD_SS_SW_ENTRIES entries in .bss; a spill into
 * a full software stack jumps to od_ss_sw_full (weak; the default waits forever).
 */
#ifndef OD_SS_H
#define OD_SS_H

#define OD_SS_SW_ENTRIES 12
#define OD_SS_ENTRY_BYTES (21 * 4)

#ifndef __ASSEMBLER__
void od_ss_trap_vector(void);
void od_ss_spill(void);
void od_ss_fill(void);
#endif

#endif /* OD_SS_H */
