Registers
=========

CSR numbers are constants in ``rtl/pkg/od_isa_pkg.sv``. Access rules follow the RISC-V privileged
architecture: a CSR whose number encodes machine level (bits [9:8] = 11) is illegal in user mode;
writing a read-only CSR (bits [11:10] = 11) is illegal; an unimplemented CSR number is illegal.
Illegal CSR accesses raise illegal instruction with the instruction bits in mtval.

A debugger reaches every CSR of these tables while the core is halted through the CSR window of
the debug port (doc/debug.rst, Register map: ``0x4000 + 4n``), with machine privilege and
without the ``mcounteren`` check; the read-only and ``mstatus.FS`` rules still apply (while FS
is Off every debug access of ``fflags``, ``frm`` and ``fcsr``, reads included, is illegal), and
an illegal access ends with ``ERR_ILLEGAL``. The write takes the value as written, through the
same write broadcast as a CSR instruction at W, with the same WARL rules; a debug write of an FP
CSR therefore sets FS to Dirty. The FPRs are reached through the debug port's FPR window, which
the FS rule does not restrict (doc/debug.rst, Floating-point state and ``mstatus.FS``). The debug PC (``DPC``) is
not a CSR: it is the debug port's own register.

Standard CSRs
-------------

=====================  ======  =========================================================================
CSR                    access  implementation
=====================  ======  =========================================================================
mstatus (0x300)        MRW     MIE [3], MPIE [7], MPP [12:11] (00 U, 11 M; writing 01/10 gives 00),
                               FS [14:13] (floating-point state, below), SD [31] (read only,
                               ``FS == 11``); other bits read 0. mstatush (0x310) reads 0.
misa (0x301)           MRW     reads MXL = 1, I, M, C, F, U and X; writes ignored
mie (0x304)            MRW     MSIE [3], MTIE [7], MEIE [11]
mip (0x344)            MRW     MSIP [3], MTIP [7], MEIP [11] (from the interrupt controller);
                               writes are legal and ignored. MTIP and MSIP are the timer's and
                               the software source's inputs (their pending bits in level mode),
                               whatever their ``CTRL.en`` (doc/irq.rst, Sources and IDs)
mtvec (0x305)          MRW     BASE [31:2]; MODE [1:0] reads 0 (direct). Exceptions enter at BASE.
                               Interrupts enter through the vector table of the interrupt controller.
mscratch (0x340)       MRW     32 bits
mepc (0x341)           MRW     bit 0 reads 0
mcause (0x342)         MRW     interrupt [31], code [6:0] (interrupts: 16 + source ID); other bits 0
mtval (0x343)          MRW     32 bits; faulting address, or instruction bits for illegal
                               instruction (16-bit RVC bits zero-extended), the PC for EBREAK,
                               else 0
mcounteren (0x306)     MRW     CY [0], IR [2], HPM3..13 [13:3]; user reads of cycle/instret/hpm
                               counters are illegal when the bit is 0
mcountinhibit (0x320)  MRW     CY [0], IR [2], HPM3..13 [13:3]
mcycle, minstret       MRW     64-bit counters (low at 0xB00/0xB02, high at 0xB80/0xB82)
mhpmcounter3..13       MRW     64-bit event counters, events fixed (below; 10 to 13 are the
                               instruction cache's, doc/icache.rst, Event counters);
                               mhpmevent3..13 read as 3..13 and ignore writes;
                               mhpmcounter14..31 and their events read 0
cycle, instret, hpm    URO     shadows 0xC00.., 0xC80..; time/timeh (0xC01/0xC81) are illegal
mvendorid, marchid,    MRO     0, 0, 0, the hart ID sampled at reset, 0
mimpid, mhartid,
mconfigptr
fflags, frm, fcsr      URW     the FPU's CSRs (Floating-point unit page); illegal while FS is Off
pmpcfg0..15 (0x3A0),   MRW     PMP entries (doc/pmp.rst, CSRs): ``Cfg.pmp_regions`` entries (8 /
pmpaddr0..63 (0x3B0)           4), grain 4 bytes; every number of both ranges is legal in machine
                               mode, the bytes and registers of unimplemented entries read 0 and
                               ignore writes; R = 0 with W = 1 is stored with W = 0; L locks the
                               entry (and a TOR entry's lower bound) until reset; a write refetches
                               the next instruction
=====================  ======  =========================================================================

Reset state: machine mode; ``mstatus`` MPP = 11 (M), MIE = MPIE = 0, FS = 00 (Off); every other
CSR 0 except ``misa`` and the ID registers. With every PMP entry OFF after reset, machine mode may
access everything and user mode nothing: software programs at least one PMP entry before it
enters user mode. ``mhartid`` takes ``hart_id_i`` in the first cycle after reset.
A CSR write to a counter half takes precedence over that cycle's increment.

``instret`` counts instructions that retire, committed or predicated off; trapping instructions do
not count. Event counters: 3 ITCM reads, 4 loop-buffer hits, 5 cycles in which two instructions
issued, 6 mispredicted branches and jumps, 7 bank conflicts (a requester lost a TCM bank to a
higher priority one), 8 stolen slots (forced AXI-slave slots), 9 interlock stall cycles.
Reads of cycle, mcycle and the event counters are not predictable by the reference model; the
scoreboard takes the value the design read.

``mstatus.FS`` (the privileged specification's floating-point context status, field values
00 Off, 01 Initial, 10 Clean, 11 Dirty):

* the field is read/write with all four values legal; a CSR write of ``mstatus`` stores bits
  [14:13] as written (that write itself does not set Dirty). It resets to Off. Trap entry and
  MRET leave it unchanged;
* while FS is Off every F instruction (OP-FP, FMADD/FMSUB/FNMSUB/FNMADD, FLW, FSW, and the
  compressed C.FLW, C.FSW, C.FLWSP, C.FSWSP) and every access of ``fflags``, ``frm`` and ``fcsr``
  (reads included) is an illegal instruction (mtval = the instruction bits);
* FS becomes Dirty (11) when, with FS not Off, an instruction commits that belongs to one of these
  groups: every instruction executed by the FPU (all OP-FP and FMADD-family instructions,
  including those whose result is a GPR and those that set no flag: FEQ/FLT/FLE, FCLASS,
  FMV.X.W, FCVT.W(U).S), FLW and C.FLW/C.FLWSP, and a CSR instruction that writes ``fflags``,
  ``frm`` or ``fcsr`` (CSRRW/CSRRWI always; CSRRS/CSRRC only with ``rs1 != x0``,
  CSRRSI/CSRRCI only with a nonzero immediate). FSW, C.FSW, C.FSWSP and CSR reads leave FS
  unchanged. An instruction that traps, is killed or is predicated off changes nothing. The
  setting is the conservative form the privileged specification allows (an FPU instruction that
  leaves the FP state unchanged still sets Dirty); a software write of Initial or Clean is only
  changed back to Dirty by such an instruction;
* ``SD`` (bit 31) reads 1 exactly when FS is Dirty; it is not writable.

The FS change takes effect for the instruction after the one that caused it: changes by a CSR write
are serializing; the Dirty setting by an FP instruction does not change whether FS is Off, so it
never changes the legality of an instruction in flight.

Custom user CSRs (DSP programmer's state)
-----------------------------------------

All user read/write (0x800 to 0x8FF). They are serializing like every CSR access.

===========  ===============  ===================================================================
number       name             content
===========  ===============  ===================================================================
0x800        odflags          [7:0] static flags f7..f0; [11:8] V flags of acc3..acc0
0x801        odgprsat         bit i: V flag of x[i]; bit 0 reads 0 and ignores writes
0x802-0x804  lp0start..cnt    loop 0 start, end (exclusive), count; bit 0 of start/end reads 0
0x805-0x807  lp1start..cnt    loop 1
0x808        odarmode         [7:0] bit-reversed update enable of a7..a0
0x809        odlbctl          [0] loop-buffer lock mode (RW); writing 1 to [1] unlocks all lines,
                              writing 1 to [2] invalidates all lines; [2:1] read 0
0x810-0x817  a0..a7           address registers
0x818-0x81F  m0..m7           modifiers
0x820-0x827  b0..b7           modulo bases
0x828-0x82F  l0..l7           modulo lengths (0: linear)
0x830+2i     acc{i}l          accumulator i bits [31:0]
0x831+2i     acc{i}h          accumulator i bits [39:32], sign-extended on read; a write takes
                              [7:0] and keeps the low bits
===========  ===============  ===================================================================

A CSR instruction that writes ``odgprsat`` or ``odflags`` applies the CSR write after its own GPR
write: ``csrrw x5, odgprsat, x6`` leaves the V flag of x5 equal to bit 5 of x6.

Writing an accumulator, GPR-saturation or flag CSR changes only the named bits: a write of
acc{i}l keeps bits [39:32], and the accumulator's dynamic flags follow the new value (V = 0).

Custom machine CSRs
-------------------

===========  ==========  ======================================================================
number       name        content
===========  ==========  ======================================================================
0x7C0        odcfg       [0] static branch prediction: backward taken, forward not taken, the
                         BTB still gives targets (for worst-case timing analysis)
0x7C1        odlevel     [3:0] current interrupt level (trap unit; doc/trap.rst, Shadow stack)
0x7C2        odthresh    [3:0] interrupt threshold
0x7C3        odssctl     shadow-stack count, depth, spilled count, EXC bit, SPILL and FILL
                         commands
0x7C4        odvtab      interrupt vector-table base in the ITCM (512-byte aligned, WARL)
0x7C5        odssidx     shadow-stack window word index
0x7C6        odssdata    shadow-stack window data (read: oldest entry; write: staging entry)
0x7C8        odicctl     instruction cache control and status (doc/icache.rst, Register and
                         CSR map); a write refetches the next instruction
0x7C9        odicinva    a write invalidates every unlocked cache line; reads 0; refetches
0x7CA        odicinvl    a write invalidates the cache line of the byte address written;
                         reads 0; refetches
0x7CB        odicpf      a write prefetches the cache line of the byte address written;
                         reads 0; refetches
0x7CC        odicncb     non-cacheable window base [31:5] and enable [0]; refetches
0x7CD        odicncm     non-cacheable window mask [31:5]; refetches
===========  ==========  ======================================================================

Reserved custom CSR numbers are illegal until their unit is built.

Core-local memory-mapped registers
----------------------------------

The core-local region starts at ``periph_base`` (0x0004_0000 in both shipped configurations, 64 KB).
It holds the interrupt controller, the machine timer, the software interrupt, the bus-error
capture registers, the TCM starvation limit and the TCM ECC registers (``ECCCTRL``, ``ECCSTAT``,
``ECCINIT``, ``ECCCNT[0..2]``, ``ECCREC``, ``ECCRECOFF``, ``ECCINJ``, ``ECCINJLO``, ``ECCINJHI`` at
0x3100 to 0x3138; doc/tcm.rst, ECC) and the instruction cache registers (``ICINFO``,
``ICPERRCNT``, ``ICPREC``, ``ICPRECADDR``, ``ICINJ`` at 0x3200 to 0x3210, other offsets of
0x3200 to 0x32FF answer an access fault; doc/icache.rst, Register and CSR map); the register map is on the interrupt-controller page
(doc/irq.rst, Register map). ``sw/include/od_dsp_regs.h`` names every offset and field;
The instruction trace registers are at 0x3300 to 0x332C and the trace RAM window at 0x8000 to
0x8000 + ``Cfg.trace_ram_bytes`` - 1 (doc/trace.rst, Registers).
``sw/include/od_dsp_drv.h`` has the ECC helpers (``od_ecc_inject``, ``od_ecc_init``) and the trace
helpers (``od_trace_start``, ``od_trace_stop``, ``od_trace_drain``). The debug port does not reach this region (a memory access to
it ends with ``ERR_ACCESS``). The LSU reaches it through the controller's register port:
32-bit, 16-bit and 8-bit loads and stores; an offset outside the map raises a precise load or
store access fault (mtval the address). Loads have no side effects. A store takes effect in the
cycle after it leaves W; a later load (in program order) reads the new value.

Debug port registers
--------------------

The APB debug port (``apb_req_i``/``apb_rsp_o`` of ``od_dsp_top``, debug clock domain) has its
own register map, 16-bit offsets: identification, status, run commands, control (halt on reset,
EBREAK halt), halt cause, error code, memory access, breakpoints, watchpoints, the GPR, FPR,
DPC and CSR windows of a halted core, the loop-buffer window and the instruction cache window
(0x3400 to 0x3414, doc/icache.rst, Debug); the trace encoder's registers
are at 0x3800 to 0x382C (doc/trace.rst, Registers). The map with every field and
reset value is on the debug page (doc/debug.rst, Register map).
