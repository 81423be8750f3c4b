Registers
---------

The host reaches the block through an AMBA APB4 slave with a 32-bit data bus
and a 4 KB address window (``paddr[11:0]``). Registers are 32-bit words at
word-aligned byte addresses. ``paddr[1:0]`` and ``pprot`` are ignored. Every
transfer completes with zero wait states, including reads of the tap window.
The register block is zr_csr. The names below are those of the C header
``sw/zr_regs.h``, which gives every address, field and reset value as a macro.

Transfer timing
~~~~~~~~~~~~~~~

A transfer takes effect at the rising edge that ends its access phase (the
edge at which ``psel``, ``penable`` and ``pready`` are high). You see a
written value on the read port and on the ``csr_*`` setting outputs from
that edge on. A read returns the value that the register holds during the
access phase.

``pslverr`` is valid only with ``pready``. A refused transfer changes no
register and no output. The only exception is the status of a refused arm or
cancel, given under Refused transfers. A read that is refused returns 0.

``pstrb`` selects the byte lanes that a write changes. Bytes whose strobe is
low keep their value in RW registers and clear nothing in the W1C register. A
command in ``CMD`` or ``CMT_CTRL`` acts only if ``pstrb[0]`` is high. A write
to the tap window must have all four strobes set.

Reserved bits read as 0 and ignore writes. Reads of the write-only command
registers return 0.

Reset
~~~~~

While ``rst_n`` of zr_csr is low, ``pready`` is low, no transfer is accepted
and every register returns to the reset value given in the tables. ``pready``
rises at the first rising edge at which zr_csr sees ``rst_n`` high and stays
high until the next reset. At the top level this is three rising edges after
the ``rst_n`` port rises, because of the two-stage reset synchronizer. A
transfer whose access phase is in progress when reset is asserted is dropped.
The host must start it again after reset. An access phase that falls in the
cycle in which ``pready`` is still low is extended by one wait state.

The valid bit of ``csr_sb`` rises at the same edge as ``pready``. The beat on
the ADC port in the cycle after that edge is beat 0, with symbol index 0.

Address map
~~~~~~~~~~~

=============== ====================================================
Byte address    Group
=============== ====================================================
0x000 to 0x004  Identification and configuration
0x010 to 0x01C  Commands and commit index
0x020 to 0x028  Status and input index
0x030 to 0x034  Interrupt
0x100 to 0x190  Shadowed settings
0x1A0 to 0x1B4  Shadowed monitor settings
0x200 to 0x208  Counters
0x210 to 0x22C  Monitor readouts and the front-end counter
0x230 to 0x250  Monitor estimates
0x260 to 0x27C  64-bit event counters
0x800 to 0x94C  Tap window (84 words)
=============== ====================================================

Any other address is unmapped, and so is every word inside these groups
that the tables below do not list. Reads and writes to it are refused with
``pslverr``.

The tables use these access types:

============ ==============================================================
Access       Behaviour
============ ==============================================================
RO           Read only. A write is refused.
RW           Read and write.
RW, shadowed Read and write. A write is refused while the bank is locked.
W1C          Read, and write 1 to clear a bit.
WO           Write-only command. A read returns 0.
============ ==============================================================

Identification and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ========= ====== ======= ============================================
Address Register  Bits   Access  Reset and meaning
======= ========= ====== ======= ============================================
0x000   ID        31:0   RO      0x5A520100, block identifier
0x004   CONFIG    7:0    RO      LANES, symbols per beat (``ZR_LANES``)
0x004   CONFIG    15:8   RO      UPD_LANES, update lanes (``ZR_UPD_LANES``)
======= ========= ====== ======= ============================================

A 52-lane build reads ``CONFIG`` as 0x00000834, an 8-lane build as
0x00000808 and a 4-lane build as 0x00000404.

Commands and commit index
~~~~~~~~~~~~~~~~~~~~~~~~~

======= ========== ====== ============ ======= ==================================
Address Register   Bits   Access       Reset   Field
======= ========== ====== ============ ======= ==================================
0x010   CMD        0      WO           0       REACQ, start a reacquisition
0x010   CMD        1      WO           0       SNAP, take a tap snapshot
0x010   CMD        2      WO           0       CNT_CLR, clear the three counters
0x014   CMT_CTRL   0      WO           0       ARM, arm a commit
0x014   CMT_CTRL   1      WO           0       CANCEL, cancel the armed commit
0x014   CMT_CTRL   2      WO           0       PRE, load the tap preload (with
                                               ARM)
0x014   CMT_CTRL   3      WO           0       NEXT, commit at the earliest beat
                                               boundary (with ARM)
0x018   CMT_IDX_LO 31:0   RW, shadowed 0       Commit symbol index S, bits 31:0
0x01C   CMT_IDX_HI 31:0   RW, shadowed 0       Commit symbol index S, bits 63:32
======= ========== ====== ============ ======= ==================================

The commands act at the access edge of the write:

* REACQ sets the ``reacq`` bit of ``csr_sb`` on the beat whose sideband is
  set at the edge after the access edge. If that beat carries ``cmt``, the bit
  is set on the beat after it instead. Further REACQ writes before the bit is
  set are merged into one. A REACQ whose access edge sets the bit starts
  another reacquisition on the next beat.
* SNAP drives ``csr_snap`` high for exactly the cycle after the access edge.
* CNT_CLR sets ``CNT_TAP_SAT``, ``CNT_TR_SAT`` and ``CNT_SLIP`` to 0. Counts
  that arrive in the access cycle are lost.

PRE and NEXT are read only together with ARM and are ignored otherwise. A
write that sets both ARM and CANCEL is refused.

Status and input index
~~~~~~~~~~~~~~~~~~~~~~

======= ========= ====== ====== ===== ===========================================
Address Register  Bits   Access Reset Field
======= ========= ====== ====== ===== ===========================================
0x020   STATUS    0      RO     0     ARMED, a commit is armed and no marker has
                                      been set
0x020   STATUS    1      RO     0     MARKED, the first marker has been set and
                                      the commit has not completed
0x020   STATUS    2      RO     0     LOCKED, the shadow bank is locked
                                      (ARMED or MARKED)
0x020   STATUS    3      RO     0     DONE, the last armed commit completed
0x020   STATUS    4      RO     0     ARM_REFUSED, the last arm was refused
0x020   STATUS    5      RO     0     CANCEL_REFUSED, the last cancel was refused
0x020   STATUS    6      RO     0     PRE, the commit in flight loads the preload
0x020   STATUS    8      RO     0     RDE, zr_err runs RDE (``err_rde``)
0x020   STATUS    9      RO     0     EQ_LOCK, equalizer lock (``mon_eq_lock``)
0x020   STATUS    10     RO     0     CAR_LOCK, carrier lock (``mon_car_lock``)
0x020   STATUS    11     RO     0     TIM_LOCK, timing lock (``mon_tim_lock``)
0x020   STATUS    12     RO     0     LOS, loss of signal (``mon_los``)
0x020   STATUS    13     RO     1     SING_HOLD, the singularity hold-off runs
                                      (``mon_sing_hold``)
0x024   INDEX_LO  31:0   RO     0     Input index I, bits 31:0
0x028   INDEX_HI  31:0   RO     0     Input index I, bits 63:32, as latched
======= ========= ====== ====== ===== ===========================================

DONE is cleared by the next accepted arm. ARM_REFUSED is updated by every
arm, and CANCEL_REFUSED by every cancel. RDE shows ``err_rde`` as zr_err
drives it.

The input index I counts symbols. Beat b has index I = L b. A read of
``INDEX_LO`` returns the low word of the index of the beat that is on the ADC
port in the cycle after the access phase. This is the I that an arm in the
same cycle is checked against. The same read latches the high word of that
index, and a later read of ``INDEX_HI`` returns the latched word. Read
``INDEX_LO`` first to get a consistent 64-bit value.

Interrupt
~~~~~~~~~

=========== ===== ========== =========== ======================================
Register    Bit   Field      Reset       Set when
=========== ===== ========== =========== ======================================
INT_STATUS  0     CMT_DONE   0           a commit completes
INT_STATUS  1     CMT_FAIL   0           an arm is refused or a cancel accepted
INT_STATUS  2     TAP_SAT    0           ``upd_sat_cnt`` is not 0 in a cycle
INT_STATUS  3     TR_SAT     0           ``tr_sat`` is high in a cycle
INT_STATUS  4     SLIP       0           ``cpr_slip_cnt`` is not 0 in a cycle
                                         with the carrier acquired
INT_STATUS  5     LOCK       0           one of the three lock states rises
INT_STATUS  6     UNLOCK     0           one of the three lock states falls
INT_STATUS  7     LOS        0           ``mon_los`` rises
INT_STATUS  8     LOS_END    0           ``mon_los`` falls
INT_STATUS  9     SING       0           ``mon_sing_req`` is high
INT_STATUS  10    SNR        0           ``mon_snr_stb`` is high (new estimate)
INT_STATUS  13    FE_SAT     0           ``fe_sat`` is not 0 in a cycle
=========== ===== ========== =========== ======================================

Bits 5 to 8 are set at the edge that ends the first cycle in which the new
state shows on the zr_mon output, and bits 9 and 10 at the edge that ends the
cycle of the pulse.

``INT_STATUS`` is at 0x030 with access W1C. ``INT_ENABLE`` at 0x034 is RW,
not shadowed, with the same bit positions and a reset value of 0. A bit
that is set and cleared at the same edge stays set, so no event is lost.

``irq`` is registered. It is high in every cycle that follows a cycle in
which ``INT_STATUS`` AND ``INT_ENABLE`` is not zero, and it is low in reset.
A commit that completes at edge ``t`` therefore raises ``irq`` at edge
``t + 1``.

Shadowed settings
~~~~~~~~~~~~~~~~~

These registers drive the ``csr_*`` ports of zr_top with the same names in
lower case. Their reset values are the ``ZR_RST_*`` values of ``zr_cfg.vh``.
Each unit switches its own active copy at the commit, so a write here has no
effect on the data path until a commit is armed and completes.

======= ============== ====== ============= ========= ========================
Address Register       Bits   Field         Reset     Port
======= ============== ====== ============= ========= ========================
0x100   MODE           0      FMT           1         ``csr_fmt`` (1 = 16QAM)
0x110   FE_CTRL        0      DC_EN         1         ``csr_dc_en``
0x110   FE_CTRL        1      GS_EN         0         ``csr_gs_en``
0x110   FE_CTRL        2      GS_FRZ        0         ``csr_gs_frz``
0x110   FE_CTRL        11:8   DC_SHIFT      10        ``csr_dc_shift``
0x110   FE_CTRL        15:12  GS_BLK        4         ``csr_gs_blk``
0x110   FE_CTRL        19:16  GS_STEP       14        ``csr_gs_step``
0x110   FE_CTRL        31:20  GS_PWR        400       ``csr_gs_pwr``
0x114   FE_GAIN_X      15:0   GAIN_XI       16384     ``csr_gain_xi``
0x114   FE_GAIN_X      31:16  GAIN_XQ       16384     ``csr_gain_xq``
0x118   FE_GAIN_Y      15:0   GAIN_YI       16384     ``csr_gain_yi``
0x118   FE_GAIN_Y      31:16  GAIN_YQ       16384     ``csr_gain_yq``
0x11C   FE_SKEW        6:0    SKEW_X        0         ``csr_skew_x``
0x11C   FE_SKEW        14:8   SKEW_Y        0         ``csr_skew_y``
0x120   TR_CTRL        0      TR_EN         1         ``csr_tr_en``
0x120   TR_CTRL        12:8   KP            7         ``csr_tr_kp``
0x120   TR_CTRL        20:16  KI            14        ``csr_tr_ki``
0x120   TR_CTRL        26:24  GEAR_KP       4         ``csr_tr_gkp``
0x120   TR_CTRL        30:28  GEAR_KI       7         ``csr_tr_gki``
0x124   TR_SYN         7:0    DLY           8         ``csr_tr_dly``
0x124   TR_SYN         15:8   IVL           4         ``csr_tr_ivl``
0x130   ERR_CMA_BEATS  15:0   CMA_BEATS     2048      ``csr_cma_beats``
0x134   ERR_CMA_R2     15:0   CMA_R2        13516     ``csr_cma_r2``
0x138   ERR_QPSK_R2    15:0   QPSK_R2       10240     ``csr_qpsk_r2``
0x13C   ERR_QAM_R2A    15:0   QAM_R2A       2048      ``csr_qam_r2a``
0x140   ERR_QAM_R2B    15:0   QAM_R2B       10240     ``csr_qam_r2b``
0x144   ERR_QAM_R2C    15:0   QAM_R2C       18432     ``csr_qam_r2c``
0x148   ERR_QAM_THR_LO 15:0   QAM_THR_LO    6144      ``csr_qam_thr_lo``
0x14C   ERR_QAM_THR_HI 15:0   QAM_THR_HI    14336     ``csr_qam_thr_hi``
0x150   ERR_AMP        3:0    SHIFT         12        ``csr_amp_shift``
0x154   ERR_AMP_TGT    15:0   QAM           4352      ``csr_amp_qam``
0x154   ERR_AMP_TGT    31:16  QPSK          6400      ``csr_amp_qpsk``
0x158   ERR_LADDER     15:0   RUNG_BEATS    2048      ``csr_rung_beats``
0x160   UPD_CTRL       1:0    MSEL          see below ``csr_upd_msel``
0x160   UPD_CTRL       11:8   STEP          8         ``csr_upd_step``
0x160   UPD_CTRL       19:16  FREEZE        0         ``csr_upd_freeze``
0x160   UPD_CTRL       27:24  LEAK          0         ``csr_upd_leak``
0x164   UPD_SPIKE      15:0   SPIKE         24576     ``csr_upd_spike``
0x168   UPD_LADDER     3:0    START         5         ``csr_upd_start``
0x170   FOE_CTRL       0      FOE_EN        1         ``csr_foe_en``
0x170   FOE_CTRL       11:8   AVG           5         ``csr_foe_avg``
0x170   FOE_CTRL       19:16  ALPHA         10        ``csr_foe_alpha``
0x180   CPR_CTRL       0      CPR_EN        1         ``csr_cpr_en``
0x180   CPR_CTRL       15:8   SLIP_THR      40        ``csr_slip_thr``
0x190   DMAP_CTRL      7:0    LLR_SCALE     32        ``csr_llr_scale``
0x190   DMAP_CTRL      8      LLR_AUTO      1         ``csr_llr_auto``
0x1A0   MON_CTRL       3:0    BLK           8         ``csr_mon_blk``
0x1A0   MON_CTRL       8      LOS_EN        1         ``csr_mon_los_en``
0x1A0   MON_CTRL       9      SING_EN       1         ``csr_mon_sing_en``
0x1A0   MON_CTRL       19:16  LOCK_N        3         ``csr_mon_lock_n``
0x1A0   MON_CTRL       23:20  UNLOCK_N      3         ``csr_mon_unlock_n``
0x1A4   MON_LOS_THR    15:0   LO            64        ``csr_mon_los_lo``
0x1A4   MON_LOS_THR    31:16  HI            128       ``csr_mon_los_hi``
0x1A8   MON_LOS_BEATS  15:0   ON            256       ``csr_mon_los_on``
0x1A8   MON_LOS_BEATS  31:16  OFF           256       ``csr_mon_los_off``
0x1AC   MON_LOCK       7:0    EQ_THR        26        ``csr_mon_eq_thr``
0x1AC   MON_LOCK       15:8   SLIP_MAX      0         ``csr_mon_slip_max``
0x1AC   MON_LOCK       31:16  TR_THR        2048      ``csr_mon_tr_thr``
0x1B0   MON_SING       7:0    THR           230       ``csr_mon_sing_thr``
0x1B0   MON_SING       31:16  HOLD          4096      ``csr_mon_sing_hold``
0x1B4   MON_LLR        7:0    GAIN          128       ``csr_mon_llr_gain``
======= ============== ====== ============= ========= ========================

The whole-word reset values are:

============== ===========================================
Register       Reset
============== ===========================================
MODE           0x00000001
FE_CTRL        0x190E4A01
FE_GAIN_X      0x40004000
FE_GAIN_Y      0x40004000
FE_SKEW        0x00000000
TR_CTRL        0x740E0701
TR_SYN         0x00000408
ERR_CMA_BEATS  0x00000800
ERR_CMA_R2     0x000034CC
ERR_QPSK_R2    0x00002800
ERR_QAM_R2A    0x00000800
ERR_QAM_R2B    0x00002800
ERR_QAM_R2C    0x00004800
ERR_QAM_THR_LO 0x00001800
ERR_QAM_THR_HI 0x00003800
ERR_AMP        0x0000000C
ERR_AMP_TGT    0x19001100
ERR_LADDER     0x00000800
UPD_CTRL       0x00000803 (0x00000802 at 4 lanes)
UPD_SPIKE      0x00006000
UPD_LADDER     0x00000005
FOE_CTRL       0x000A0501
CPR_CTRL       0x00002801
DMAP_CTRL      0x00000120
MON_CTRL       0x00330308
MON_LOS_THR    0x00800040
MON_LOS_BEATS  0x01000100
MON_LOCK       0x0800001A
MON_SING       0x100000E6
MON_LLR        0x00000080
============== ===========================================

The gains are unsigned Q2.14 (16384 is 1.0). SKEW_X and SKEW_Y are two's
complement in units of 1/64 sample, -64 to 63. A positive skew delays Q of
that polarization, a negative one delays I. GS_PWR is the target power of
each output component in units of 2^-10. The zr_fe chapter gives the
arithmetic and when each field takes effect.

GEAR_KP and GEAR_KI are added to KP and KI, saturated at 31, for every beat
that reaches the timing loop filter while ``mon_tim_lock`` is 1. Both at 0
turn the gear off. The zr_tr chapter gives the cycle at which the lock is
taken.

MSEL selects ``m = 2^MSEL`` update lanes. Its reset value is the largest
``m`` that the build supports (3 with 8 or more lanes, 2 with 4 lanes). A
write to ``UPD_CTRL`` whose resulting MSEL gives an ``m`` above
``ZR_UPD_LANES`` is refused, so MSEL = 3 is refused in a 4-lane build. FREEZE
bit ``f`` freezes filter ``f`` (0 = xx, 1 = xy, 2 = yx, 3 = yy).

ERR_AMP SHIFT sets the gain ``2^-SHIFT`` of the amplitude loop of zr_err,
and 0 turns the loop off with a zero radius offset. ERR_AMP_TGT holds the
loop's target ``(2 - kappa) S^2`` for each format in unsigned Q2.14, and its
reset values belong to the reset radii. ERR_LADDER RUNG_BEATS is the number
of valid beats on each rung of the step ladder, and 0 turns the ladder off.
UPD_LADDER START is the step exponent of the first rung. The exponent then
grows by one per rung up to STEP of ``UPD_CTRL``. The zr_err chapter gives
the loop and the ladder. STEP resets to 8 rather than 7, because a final step
of ``2^-7`` leaves 0.1 to 0.2 dB of misadjustment on AWGN from 10 to 16 dB
(Measured results). The product tap table was searched at this step.

LLR_AUTO selects the LLR scale of zr_dmap per symbol, like LLR_SCALE: with
1 the scale is the monitor's estimate ``mon_llr_scale``, with 0 it is
LLR_SCALE. The monitor settings are given with their arithmetic in the zr_mon
chapter. zr_mon takes them when the commit marker reaches ``cpr_sb``, and
every block uses the values that were active at its first beat. MON_LLR GAIN
is the exception: it switches per symbol at ``S``, like LLR_SCALE, and the
symbols from ``S`` on are scaled with the new gain applied to the last SNR
estimate.

Counters and monitor readouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============ ====== ====== ===== ========================================
Address Register     Bits   Access Reset Content
======= ============ ====== ====== ===== ========================================
0x200   CNT_TAP_SAT  31:0   RO     0     Sum of ``upd_sat_cnt`` over all cycles
0x204   CNT_TR_SAT   31:0   RO     0     Cycles with ``tr_sat`` high
0x208   CNT_SLIP     31:0   RO     0     Sum of ``cpr_slip_cnt`` over the cycles
                                         with the carrier acquired
0x210   SLIP_IDX_LO  31:0   RO     \-    ``cpr_slip_idx[31:0]``
0x214   SLIP_IDX_HI  31:0   RO     0     ``cpr_slip_idx[63:32]``, as latched
0x218   FE_POW       23:0   RO     0     ``fe_pow`` of the last valid beat
                                         on ``fe_*`` before the access phase
0x21C   TR_FINE      15:0   RO     \-    ``tr_fine``
0x220   FOE_FREQ     15:0   RO     \-    ``foe_freq``
0x224   SNAP_SEQ     15:0   RO     \-    ``upd_snap_seq``
0x228   TAP_EPOCH    4:0    RO     \-    ``upd_epoch``
0x22C   CNT_FE_SAT   31:0   RO     0     Sum of ``fe_sat`` over all cycles
======= ============ ====== ====== ===== ========================================

The counters add their input in every cycle and saturate at 0xFFFFFFFF.
CNT_CLR clears them, ``CNT_FE_SAT`` included. Readouts marked with a dash
show the live value of another unit's output, and their reset value is that
unit's reset value.
A read of ``SLIP_IDX_LO`` latches the high word for ``SLIP_IDX_HI`` in the
same way as the input index.

``CNT_SLIP`` and INT_STATUS.SLIP take ``cpr_slip_cnt`` only while the
carrier is acquired, so the quadrant changes of an acquisition are left out.
zr_csr sets its carrier-acquired flag at the edge that ends a cycle in which
``mon_car_lock`` is 1 after a cycle in which it was 0. It clears the flag at
reset and at the edge that ends a cycle in which ``dmap_sb`` shows ``vld``
and ``reacq``, so every reacquisition, loss of signal included, waits for
the next rising carrier lock. A later loss of carrier lock does not clear
the flag, so the slips that make zr_mon drop the lock are still counted. A
count in the cycle in which the lock rises is not taken. CNT_CLR leaves the
flag alone. ``cpr_slip_idx``, ``SLIP_IDX_LO`` and ``SLIP_IDX_HI`` still
follow every slip, and zr_mon evaluates its carrier lock from the raw
``cpr_slip_cnt``.

Monitor estimates and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============= ====== ====== ===== ========================================
Address Register      Bits   Access Reset Content
======= ============= ====== ====== ===== ========================================
0x230   MON_SNR_X     15:0   RO     0     ``mon_snr_x``, SNR of X, unsigned Q10.6
0x234   MON_SNR_Y     15:0   RO     0     ``mon_snr_y``
0x238   MON_ERR_POW_X 31:0   RO     0     ``mon_err_pow_x``, error energy per beat
0x23C   MON_ERR_POW_Y 31:0   RO     0     ``mon_err_pow_y``
0x240   MON_SIG_POW_X 31:0   RO     0     ``mon_sig_pow_x``, decision energy per
                                          beat
0x244   MON_SIG_POW_Y 31:0   RO     0     ``mon_sig_pow_y``
0x248   MON_LLR_SCALE 7:0    RO     32    ``mon_llr_scale``, estimated LLR scale
0x24C   MON_ACT       15:0   RO     0     ``mon_tr_act``, timing activity
0x24C   MON_ACT       31:16  RO     0     ``mon_blk_slips``, slips of the last
                                          carrier block
0x250   MON_SNR_SEQ   15:0   RO     0     ``mon_snr_seq``, estimates since reset
0x260   CNT_SYM_LO    31:0   RO     0     Symbols delivered, bits 31:0
0x264   CNT_SYM_HI    31:0   RO     0     Symbols delivered, bits 63:32, as
                                          latched
0x268   CNT_LOS_LO    31:0   RO     0     Loss-of-signal events, bits 31:0
0x26C   CNT_LOS_HI    31:0   RO     0     Loss-of-signal events, bits 63:32
0x270   CNT_REACQ_LO  31:0   RO     0     Reacquisitions, bits 31:0
0x274   CNT_REACQ_HI  31:0   RO     0     Reacquisitions, bits 63:32
0x278   CNT_SING_LO   31:0   RO     0     Singularity reinit requests, bits 31:0
0x27C   CNT_SING_HI   31:0   RO     0     Singularity reinit requests, bits 63:32
======= ============= ====== ====== ===== ========================================

The estimates show the monitor's outputs as they change, at the cycles that
the zr_mon chapter gives. Read ``MON_SNR_SEQ`` before and after a group of
estimate reads to be sure that they belong to one block.

The four 64-bit counters count as the zr_mon chapter describes, never
saturate and are cleared only by reset (CNT_CLR leaves them). A read of a
``_LO`` word latches the high word of the same counter at the access edge,
and a later read of the ``_HI`` word returns the latched value, as for
``INDEX_LO``. Each counter has its own latch. Read the ``_LO`` word first.

Tap window
~~~~~~~~~~

The 84 words at 0x800 to 0x94C hold the complex taps in Q0.15. Word ``c``
at address ``0x800 + 4c`` is coefficient ``c = 21 f + n`` of filter ``f``
(0 = xx, 1 = xy, 2 = yx, 3 = yy) and tap ``n``. The real part is in bits
15:0 and the imaginary part in bits 31:16.

A read returns coefficient ``c`` of the last snapshot taken in zr_upd. It
never shows a value you have written. Take a snapshot with SNAP, then read
``SNAP_SEQ`` until it has advanced, then read the window.

A write goes to the preload buffer in zr_upd. ``csr_tap_we`` is high for the
cycle after the access edge, with ``csr_tap_addr`` = ``c`` and
``csr_tap_wdata`` = the written word. zr_upd rounds the value to the tap's
width, saturates it and counts a saturation in ``CNT_TAP_SAT``. The preload
reaches the taps only through a commit armed with PRE.

``csr_tap_addr`` carries the low seven bits of the word address of the last
APB transfer from the edge that ends its setup phase. zr_upd drives
``upd_tap_rdata`` from it during the access phase, which is how a tap read
needs no wait state.

Commits
~~~~~~~

A commit moves every shadowed setting into the units at a symbol index
``S`` of your choice. In normal operation you:

1. Wait until STATUS.LOCKED is 0.
2. Write the shadowed settings and, for a preload, the tap window.
3. Write ``S`` to ``CMT_IDX_LO`` and ``CMT_IDX_HI``.
4. Write ``CMT_CTRL`` with ARM set, and PRE set for a preload.
5. Wait for INT_STATUS.CMT_DONE (or STATUS.DONE), then clear it.

With NEXT set in step 4, the block ignores ``CMT_IDX`` and commits at
``S = I + 3L``, where ``I`` is the input index at the access edge of the
arm. It writes that ``S`` into ``CMT_IDX_LO`` and ``CMT_IDX_HI``, so you can
read it back. Such an arm is refused only when a commit is in flight.

An arm is accepted when no commit is in flight and ``S >= I + 3L``
(``ZR_CMT_LEAD`` = 3 beats). The bank is locked from the access edge of the
arm. The markers are then placed on ``csr_sb``:

* ``cmt`` with ``off = S - I_b`` on the beat whose index ``I_b`` satisfies
  ``I_b <= S < I_b + L``. ``pre`` is set on the same beat if the arm had PRE.
* ``scmt`` with ``soff = P - 2 I_b`` on the beat that holds sample
  ``P = 2S - 10 - ZR_SMP_LOOKBACK`` (``P = 2S - 14``), that is the beat with
  ``2 I_b <= P < 2 I_b + 2L``.

The ``scmt`` beat is never later than the ``cmt`` beat. It is the same beat
when ``off >= 7`` and otherwise the beat before it, or two beats before it
when ``L`` = 4 and ``off`` is 0, 1 or 2. Each commit sets exactly one ``cmt``
and one ``scmt``.

The commit completes at the edge that ends the first cycle in which
``dmap_sb`` shows ``cmt`` and ``vld`` high, which is ``ZR_LAT_TOTAL`` cycles
after ``csr_sb`` carried it in the full block. zr_csr never completes it
sooner than that edge, even if the marker comes back early, which keeps
every commit ``ZR_LAT_TOTAL`` cycles in flight (see Spacing of commits in
the interface specification). At that edge STATUS.DONE and
INT_STATUS.CMT_DONE are set and the bank unlocks. A write whose access edge
is that same edge is still refused. The ``csr_*`` outputs do not change from
the arm to the completion, because every write to them is refused.

You can cancel an armed commit with CANCEL while STATUS.ARMED is 1. A cancel
is accepted only if no marker has been set on ``csr_sb`` before its access
edge and none is set at that edge. The bank then unlocks at the access edge
and INT_STATUS.CMT_FAIL is set. Once a marker has been set, a cancel is
refused and the commit completes, so zr_fe and zr_tr never switch without
the rest of the block. A reset also ends a commit and unlocks the bank.

Refused transfers
~~~~~~~~~~~~~~~~~

The table lists every case that ends a transfer with ``pslverr``. A refused
arm sets STATUS.ARM_REFUSED and INT_STATUS.CMT_FAIL, and a refused cancel
sets STATUS.CANCEL_REFUSED. A write with both ARM and CANCEL changes no
status or interrupt bit. No other refusal changes a status bit.

======================================== =====================================
Transfer                                 Refused when
======================================== =====================================
Read or write                            The address is unmapped
Write to a RO register                   Always
Write to a shadowed register             The bank is locked
Write to the tap window                  The bank is locked, or ``pstrb`` is
                                         not 1111
Read or write of the tap window          The word index is above 83
                                         (0x950 to 0x9FC)
Write to ``UPD_CTRL``                    The new MSEL gives ``m`` above
                                         ``ZR_UPD_LANES``
Write to ``CMT_CTRL`` with ARM           A commit is in flight (until
                                         ``ZR_LAT_TOTAL`` cycles after its
                                         ``cmt`` beat at the earliest), or
                                         ``S < I + 3L`` without NEXT
Write to ``CMT_CTRL`` with CANCEL        No commit is in flight, or a marker
                                         has been set at or before the access
                                         edge
Write to ``CMT_CTRL`` with ARM and       Always
CANCEL
======================================== =====================================

A write to ``CMT_CTRL`` with ``pstrb[0]`` low is never refused, because it
carries no command.
