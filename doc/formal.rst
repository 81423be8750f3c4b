Formal proofs
=============

The properties below are proved with SymbiYosys at small sizes. The
compressor trees of zr_mimo (see the section of that name) are proved with
Yosys and ABC.

- The host sees tap snapshots that are never torn.
- A stored tap saturates and never wraps, and every clipped update raises
  the flag that is counted in ``CNT_TAP_SAT``.
- A commit moves the settings atomically on the symbol index that the host
  names, with reacquisitions on any beat.
- The host port refuses exactly the transfers that the register chapter
  lists.
- The FEC port delivers a beat in every cycle with the index in order.
- The host port opens, and the input beats start, at the third edge after
  reset is released.

Each proof wraps the unchanged RTL in a top-level module under
``dv/formal`` that drives every input freely, keeps its own copies of the
state it checks against, and asserts one expression per property. Yosys
reads the RTL with the ``read_slang`` front end, with ``ZR_CFG_LANES`` = 4
(8 for one commit run and the tap saturation proof) and the include path
``rtl/include``. Every proof uses the ``smtbmc`` engine and closes by
k-induction, so it holds for traces of any length. The solver is yices,
except in the tap saturation proof, which uses boolector because yices did
not decide its induction step within 5 minutes. Five cover runs with the
same wrappers show that the properties are not vacuous.

Running the proofs
------------------

You run a proof with ``make formal-NAME``, or with ``make
test-formal-NAME``, which prints ``TEST PASS`` at the end. Every proof is in ``make test``. The work
folder of a proof is ``build/formal/NAME``, and the sby output is kept in
``build/formal/NAME.log``. A proof passes only when sby reports ``PASS``. A
failed, undecided or timed-out run (limit 900 s, set by ``FORMAL_TIMEOUT``)
fails the target.

=========================== ====================== ===== ===== ===== ========
Make target                 Sby file and task      Lanes Mode  Depth CPU time
=========================== ====================== ===== ===== ===== ========
formal-upd-snap-host        upd_snap host          4     prove 3     58 s
formal-upd-snap             upd_snap upd           4     prove 3     89 s
formal-upd-snap-cover       upd_snap upd_cover     4     cover 8     57 s
formal-upd-coef-edge        upd_coef edge          8     prove 6     17 s
formal-upd-coef-full        upd_coef full          8     prove 6     32 s
formal-upd-coef-edge-cover  upd_coef edge_cover    8     cover 8     4 s
formal-upd-coef-full-cover  upd_coef full_cover    8     cover 8     4 s
formal-csr-commit           csr_commit commit      4     prove 12    172 s
formal-csr-commit-l8        csr_commit commit_l8   8     prove 12    150 s
formal-csr-cover            csr_commit cover       4     cover 70    106 s
formal-fec                  fec prove_l4           4     prove 96    99 s
formal-fec-cover            fec cover_l4           4     cover 140   23 s
=========================== ====================== ===== ===== ===== ========

The CPU time is the user and system time of one run of ``make
formal-NAME``, which includes sby, Yosys and the solvers. It was measured
one proof at a time on a shared machine with a load of 12 to 28 on 8 cores,
where the wall time was 1 to 4 times the CPU time. A prove run keeps two
solver processes busy at once (base case and induction). The zr_upd snapshot
proofs use the non-uniform test tap table (``ZR_CFG_TAPS_TEST``), which
exercises every shift from 0 to 15.

Snapshot coherence
------------------

The snapshot proof runs on zr_upd_host alone (``formal-upd-snap-host``) and
on the whole of zr_upd (``formal-upd-snap``). On zr_upd_host the tap bus is a
free input in every cycle. The only constraint on it is that each part is a
sign extension of its stored width, which zr_upd guarantees by construction
and which the zr_upd proof asserts again as a lemma. On zr_upd every input
is free, including the sideband, errors and window samples, so the taps move
under updates, reacquisitions and preload commits. The Y reinit request
``mon_sing_req`` is a free input as well, so the proof also holds under
reinit writes.

The wrapper copies all 84 coefficients of ``upd_taps`` into a shadow in
every cycle in which ``csr_snap`` is high, and counts those cycles.
``rst_n`` is low in the first cycle and free after it, so resets in
mid-traffic are included.

================== ==========================================================
Property           Statement
================== ==========================================================
a_read_snapshot    For every address ``c`` below 84, ``upd_tap_rdata`` equals
                   shadow coefficient ``c`` with each part shifted left by
                   ``15 - bw``. One assertion is made per coefficient.
a_read_outside     An address of 84 or more reads 0.
a_read_stable      For an unchanged address, ``upd_tap_rdata`` changes only
                   in the cycle after ``csr_snap``.
a_seq_count        ``upd_snap_seq`` equals the number of ``csr_snap`` cycles
                   since reset, modulo 2^16.
a_seq_step         ``upd_snap_seq`` steps by exactly one after each
                   ``csr_snap`` cycle and holds otherwise.
================== ==========================================================

Because the shadow takes every coefficient in the cycle of ``csr_snap`` and
each read is checked against it, the snapshot holds ``upd_taps`` as shown in
that cycle (a write at the end of that cycle is not included), and every
read returns a value from the latest snapshot only. The real and imaginary
parts of a word are checked together, so they never come from two
snapshots.

Port-level properties alone are not inductive, because a coefficient that
is never addressed can hold any value. The lemmas ``l_snap_re`` and
``l_snap_im`` close the induction by equating the stored snapshot registers
(``g_coef[c].snap_re`` and ``snap_im`` in zr_upd_host) with the shadow.
``l_shadow_re`` and ``l_shadow_im`` state that the shadow is sign-extended.
If these registers are renamed, you must update the hierarchical names in
``zr_upd_host_fv.sv`` and ``zr_upd_fv.sv``.

Tap saturation
--------------

The saturation proof runs on one zr_upd_coef at 8 lanes, so the gradient
sum has eight slots. It is run for a one-bit tap of the product table and
the centre tap of the reference table, chosen with the macro
``ZR_FV_COEF``. The wrapper takes ``bw`` and ``d`` from the table, so the
proof follows the table if it changes.

===================== ===== ==== === == =====================================
Make target           Coef  bw   d   W  Reason
===================== ===== ==== === == =====================================
formal-upd-coef-edge  40    0    0   1  Tap 19 of hxy in the product table,
                                        with no fractional bit and a single
                                        stored bit
formal-upd-coef-full  10    15   0   16 Centre tap of hxx in the reference
                                        table, full Q0.15 width, with the
                                        spike
===================== ===== ==== === == =====================================

Every input is free in every cycle: the errors and samples of the slots,
both slot selections, the leakage shift (0 to 15), ``upd_en``, ``load_en``
and ``rst_n``. Two constraints come from the ports of the coefficient.

* ``shift_a`` and ``shift_b`` are at most 18, the ``SHIFT_MAX`` for which
  the sum is sized. zr_upd drives ``18 - log2 U - k``, which is at most 16.
* The load values are sign extensions of ``W`` bits, because zr_upd loads
  only the preload buffer, the start set and the reinit taps, which are
  stored at that width.

The sby script cuts the product of each slot (``term_re`` and ``term_im``)
into a free 26-bit value in every cycle. This is sound, because the
properties then hold for any term, every product included, and it keeps the
multipliers out of the solver. The proof starts from the stage-3 sums
``s3_a_*`` and ``s3_b_*``. That the 26-bit terms and 29-bit sums are exact
follows from their widths and is not part of the proof. The wrapper
recomputes the rest of the pipeline from the zr_upd chapter with wider
arithmetic that cannot overflow (50 bits for the scaled sum, 20 bits for
the tap), using its own copies of the shifts and the leakage.

============== ===============================================================
Property       Statement
============== ===============================================================
a_delta        ``s4_delta_*`` equals ``sat16(rhu(X, 22))`` of the sums and
               shifts of the previous cycle, and ``s4_delta_sat`` is set
               exactly when that clips.
a_tap_next     After an update the stored part is
               ``satW(H + rsym(delta, 15 - bw) - lk)``, after a load it is
               the load value, and otherwise it holds.
a_sat_flag     ``sat`` of the part is set exactly after an update in which
               ``delta`` or the new tap clipped, and is clear after a load
               or when nothing was written.
a_range        ``tap_re`` and ``tap_im`` are sign extensions of ``W`` bits.
a_reset        In reset the real part holds ``satW(rsym(ZR_RST_SPIKE, 15 -
               bw))`` for the centre tap of hxx or hyy and 0 otherwise, the
               imaginary part holds 0 and ``sat`` is clear.
============== ===============================================================

Together, ``a_tap_next`` and ``a_sat_flag`` show that the tap never wraps
and that every clipped update raises the flag that zr_upd counts. The properties use the internal
names ``s3_a_re``, ``s3_a_im``, ``s3_b_re``, ``s3_b_im``, ``s4_delta_re``,
``s4_delta_im``, ``s4_delta_sat``, ``term_re`` and ``term_im`` of
zr_upd_coef, and you must update ``zr_upd_coef_fv.sv`` and
``upd_coef.sby`` if they change. Two planted faults, each applied to a copy
of zr_upd_coef and run by hand as a bounded check of depth 6 at coefficient
10, fail as expected: saturation replaced by truncation fails
``a_tap_next`` at step 4, and ``sat`` without the ``delta`` flag fails
``a_sat_flag`` at step 4.

Commit atomicity
----------------

The commit proof runs on zr_csr. The APB4 master is free within the
protocol: ``psel`` is low in the first cycle, ``penable`` rises only in the
cycle after a setup phase, an access phase repeats while ``pready`` is low,
and ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` hold from setup to the
end of the access. The master is not reset, so an access phase that spans a
reset completes after it. The readout and monitor inputs are free in every
cycle, and so is ``mon_los``. A loss of signal can therefore start, end or
hold at any cycle, which puts ``reacq`` on any beat, and host REACQ commands
come from the free master as well. ``dmap_sb`` is
``csr_sb`` delayed by 4 cycles in the wrapper, with the delay stages reset.
The design waits for the marker whatever the delay, and for ``ZR_LAT_TOTAL``
cycles after the ``cmt`` beat when the marker comes back sooner, so the
short delay also covers an early marker.

The wrapper counts the beats on ``csr_sb`` (index ``I`` of the beat shown in
the current cycle, stepping by ``L`` on every valid beat), keeps its own copy
of ``S`` from accepted writes to ``CMT_IDX_LO`` and ``CMT_IDX_HI`` (with
``pstrb``) and from arms with NEXT, and follows each commit from the access
edge of an accepted arm until the edge that ends the later of the cycle in
which ``dmap_sb`` shows the ``cmt`` marker and the cycle in which ``I``
reaches ``I_c + ZR_LAT_TOTAL L``, ``I_c`` being the index of the ``cmt``
beat, or until an accepted cancel. In the table this interval is called
open. The sample index is ``P = 2S - 14``. Note that ``I`` here is the
index of the beat on ``csr_sb`` in the current cycle, so an arm sees the
input index ``I + L``.

================= ============================================================
Property          Statement
================= ============================================================
a_settings_hold   Every ``csr_*`` setting output (all 61, the sample-domain
                  and monitor settings included) keeps its value from the
                  arm while the commit is open and in the cycle after it
                  completes. Each such cycle is compared with the cycle
                  before it.
a_locked_refused  A write to a shadowed register, the commit index or the tap
                  window while the commit is open ends with ``pslverr``.
a_tap_write       ``csr_tap_we`` is high exactly in the cycle after an
                  accepted tap-window write.
a_idx_read        A read of ``CMT_IDX_LO`` or ``CMT_IDX_HI`` returns the
                  wrapper's copy of ``S``, so a refused write changed nothing.
a_unlocked        A write to ``CMT_IDX_LO`` or ``CMT_IDX_HI`` is accepted when
                  no commit is open.
a_arm_rule        An arm is refused exactly when a commit is open, or when
                  NEXT is clear and ``S`` is below ``I + L + 3L``, where
                  ``I + L`` is the index of the next beat.
a_mark_open       A ``cmt`` or ``scmt`` marker appears only while a commit is
                  open, so never after a cancel.
a_cmt_once        At most one ``cmt`` marker per accepted arm.
a_scmt_once       At most one ``scmt`` marker per accepted arm.
a_cmt_place       Until its marker is set, the open commit puts ``cmt`` on a
                  beat exactly when ``I <= S < I + L``.
a_cmt_off         ``off = S - I`` on the marked beat.
a_scmt_place      Until its marker is set, the open commit puts ``scmt`` on a
                  beat exactly when ``2I <= P < 2I + 2L``.
a_scmt_off        ``soff = P - 2I`` on that beat.
a_done_once       The commit completes only after its one ``cmt`` marker.
a_cancel_refused  A cancel is refused when no commit is open or a marker has
                  been set.
a_cancel_clean    After an accepted cancel, the next beat carries no marker,
                  so a marker set at the access edge forces a refusal.
a_cancel_taken    A cancel of an open commit is accepted when no marker was
                  set before or at its access edge.
a_tap_read        A tap-window read returns ``upd_tap_rdata`` without
                  ``pslverr``, with ``csr_tap_addr`` equal to the word index.
a_snap_pulse      ``csr_snap`` is high exactly in the cycle after an accepted
                  SNAP command.
a_beat_steady     Once valid, ``csr_sb`` stays valid until reset.
a_reacq_place     A beat carries ``reacq`` exactly when a request (``mon_los``
                  or an accepted REACQ) was made two cycles before it, or was
                  due on the beat before it and that beat carried ``cmt``,
                  and the beat itself carries no ``cmt``.
a_reacq_cmt       No beat carries both ``reacq`` and ``cmt``.
a_flight_lock     The commit stays open until ``I >= I_c + ZR_LAT_TOTAL L``.
a_space_need      An ``scmt`` after an earlier ``cmt`` lies at least
                  ``ZR_LAT_TR + 3`` beats after that ``cmt`` beat, where the
                  dual path is free.
a_space_beat      It lies at least ``ZR_LAT_TOTAL + 3`` beats after it.
a_space_s         Its ``S`` is at least ``I_c + (ZR_LAT_TOTAL + 5) L``.
a_space_p         Its ``S`` is at least ``(ZR_LAT_TOTAL + 4) L + 1`` above
                  the ``S`` of the last ``scmt``, so ``P`` is at least
                  ``2 (ZR_LAT_TOTAL + 4) L + 2`` above the last ``P``.
================= ============================================================

Together, ``a_cmt_place`` and ``a_done_once`` show that every completed
commit set exactly one ``cmt`` marker, on the beat that holds ``S``.
``a_tap_read`` and ``a_snap_pulse`` connect the snapshot proof to the APB
port. Because ``mon_los`` is free, every property of the table holds with
reacquisitions at any time, and ``a_reacq_place`` shows that a
reacquisition never takes the place of a commit marker. A planted fault
that lets ``reacq`` onto the ``cmt`` beat, applied to a copy of zr_csr_seq
and run by hand as a bounded check, fails ``a_reacq_place`` and
``a_reacq_cmt`` at step 6.

The index is 64 bits wide, so the proof assumes that the beat counter stays
below 2^62 (``m_index_range``). The proof therefore covers the first 2^62
symbols after a reset, which take about 5.8 years at 25 GBd. ``S`` itself is
free over the full 64 bits.

The lemmas below tie the commit sequencer to the wrapper and use internal
names of zr_csr and zr_csr_seq: ``state_q``, ``in_idx``, ``lead_idx``,
``distance``, ``cmt_idx_lo_q`` and ``cmt_idx_hi_q``. You must update
``zr_csr_fv.sv`` if they change.

============ ===============================================================
Lemma        Statement
============ ===============================================================
l_state      The sequencer state is idle, armed, split or drain as the
             wrapper sees the commit.
l_commit_idx The commit index register equals the copy of ``S``.
l_in_idx     ``in_idx`` is ``I + L`` once beats run, and 0 before.
l_lead_idx   ``lead_idx`` is ``in_idx + 3L``.
l_first_beat The wrapper index is 0 before the first beat.
l_line       Exactly one ``cmt`` marker is on its way through ``csr_sb``
             and the delay while a marked commit is open, and none
             otherwise.
l_ahead      Before its ``cmt`` marker, an open commit has ``S >= I + L``.
l_distance   The distance counter equals ``S - I + L`` before the marker.
l_drained    The sequencer's flag of a returned marker equals the wrapper's.
l_flight     The flight counter is ``ZR_LAT_TOTAL`` on the ``cmt`` beat and
             ``ZR_LAT_TOTAL - (I - I_c) / L`` after it, down to 0.
l_idle_far   With no commit open, ``I >= I_c + (ZR_LAT_TOTAL + 1) L``, and
             the same holds for an open commit before its ``cmt``
             (``l_next_far``), whose ``S`` is at least
             ``I_c + (ZR_LAT_TOTAL + 5) L`` (``l_next_s``).
l_pair       The last ``scmt`` and ``cmt`` belong to one commit, with that
             ``S`` inside the ``cmt`` beat, except between the two markers
             of an open commit (``l_split``, ``l_drain``, ``l_order``).
l_align      ``I`` and ``I_c`` are multiples of ``L``.
============ ===============================================================

Refused transfers
-----------------

The same proof checks the refusal table of the register chapter. The wrapper
decodes every access from the address map alone (the listed registers, the
84 tap words, and every other word as unmapped) and keeps the commit state
as above.

=================== ============================================================
Property            Statement
=================== ============================================================
a_refuse_table      An access ends with ``pslverr`` exactly when the table
                    gives a cause: an unmapped word, a write to a RO register,
                    a write to a shadowed register or the commit index while a
                    commit is open, a tap-window write while a commit is open
                    or without all four strobes, a tap word above 83, an
                    ``UPD_CTRL`` write whose new MSEL gives ``m`` above
                    ``ZR_UPD_LANES``, ARM and CANCEL together, a refused arm,
                    and a cancel with no commit open or after a marker. A
                    cancel in time is left to ``a_cancel_clean`` and
                    ``a_cancel_taken``, because a marker set at its access
                    edge still refuses it.
a_refuse_idle       ``pslverr`` is low outside an access phase.
a_refuse_read_zero  A refused read returns 0.
a_refuse_keeps      No ``csr_*`` setting output changes at a refused write.
=================== ============================================================

The same rules run in simulation as the concurrent assertions
``a_refuse_table`` and ``a_cancel_edge`` of ``zr_csr_chk``, which is bound
into zr_csr in the zr_csr unit benches.

FEC port order and continuity
-----------------------------

The FEC proof (``formal-fec``) runs on the whole of zr_top at 4 lanes. Every
input is free after a first cycle in reset: the ADC lanes, the APB port
without any protocol assumption, and ``rst_n``, so resets in mid-traffic,
commits of every kind, cancels, preloads, snapshots and REACQ commands are
all included. The modules that compute data only (the filters, estimators
and loops of zr_fe, zr_tr, zr_mimo, zr_foe and zr_cpr, and the whole of
zr_err, zr_upd and zr_mon) are black boxes whose outputs are cut points, so
they are free in every cycle as well. This is sound for these properties,
because the real modules can only produce values that the free outputs
already include. Among those free outputs is ``mon_los``, so loss of signal
and its reacquisition are covered too. The sideband path through every unit
and the commit sequencer of zr_csr are the real RTL.

================= ============================================================
Property          Statement
================= ============================================================
a_vld_stays       Once ``fec_vld`` is high it stays high until reset.
a_idx_step        In every cycle after a valid one, ``fec_idx`` is the
                  previous index plus ``L``.
a_idx_first       The first valid beat after reset has index 0.
a_vld_reset       ``fec_vld`` is low while ``rst_n`` is low.
a_ready_release   ``pready`` is high exactly from the third rising edge after
                  ``rst_n`` rises until the next reset, so no transfer is
                  accepted in reset or in the two cycles after it.
a_beat_release    The valid bit of ``csr_sb`` rises at the same edge as
                  ``pready`` and is low before it.
a_quiet_release   ``irq`` and ``fec_vld`` are low before that edge.
================= ============================================================

The last three properties check the reset rule of the interface chapter
through the real two-stage synchronizer of zr_top, with ``rst_n`` free
after the first cycle. The induction closes at depth 96, above the 4-lane
latency from the APB port to the FEC port, with no lemma. The proof assumes
that the index stays below 2^62 (``m_index_range``), as the commit proof
does. A planted fault that clears the valid bit of a reacquisition beat in
zr_win, applied to a copy of the RTL, fails ``a_idx_step`` at step 57, and
a copy with a three-stage reset synchronizer fails ``a_ready_release`` and
``a_beat_release`` at step 4 in a bounded check run by hand. The first four
properties also run in simulation as the concurrent assertions on
``fec_vld`` and ``fec_idx`` in ``zr_top_chk``, which the top-level testbench
binds into zr_top, together with the fixed sideband delay of each unit.

Compressor trees of zr_mimo
---------------------------

The tree proof (``make test-mutant-sum-115``) shows that the 3:2 compressor
trees of zr_mimo_dot keep the sum of their inputs modulo ``2^ACC_W``. It
runs on the product and on a copy with mutant row 115, which swaps the sum
and carry nodes of every compressor in zr_mimo_group, and so shows that the
row is equivalent. It uses Yosys and ABC rather than sby. SAT alone does not
decide the sum of even one group tree within 10 minutes, whereas SAT
sweeping (``&fraig``, then ``iprove``) proves each compressor on its own and
takes seconds.

The wrapper ``dv/mutants/zr_mimo_tree_sum.sv`` holds one zr_mimo_dot and
reads the nodes of its trees by hierarchical name. The script
``dv/mutants/prove_tree_sum.sh`` cuts level 0 of every tree into free values
in every cycle: the 48 terms of each of the 7 groups, and the 36 inputs of
the tree in zr_mimo_dot (the 35 group output registers and the constant).
The lemmas therefore hold for any product, constant and register contents,
and the rest of the design depends only on ``ACC_W``. Each lemma is an
output of the wrapper. A run passes only when the sweep reduces all 52
outputs to the constant 0 and ``iprove`` then reports them unsatisfiable.

============== ================================================================
Lemma          Statement
============== ================================================================
shape          ``ACC_W`` and the sizes of the RTL match the wrapper: 48 terms,
               6 levels and 5 outputs in every group, 36 tree inputs, 8 tree
               levels and 2 nodes at the last level.
group level    For each of the 6 levels of each of the 7 groups, the two
               outputs of every compressor add up to its three inputs modulo
               ``2^ACC_W``, and every node passed on keeps its value.
tree level     The same for each of the 8 levels of the tree in zr_mimo_dot.
final adder    ``dot_total`` is the sum of the two nodes of the last level.
============== ================================================================

Every node of a level belongs to exactly one compressor or pass, so each
level has the sum of the level below. The group output registers copy the
last group level, and the tree starts from them and ``CONST_TERM``. So in
both designs ``dot_total`` equals ``CONST_TERM`` plus the sum of the 336
terms of the previous cycle, modulo ``2^ACC_W``. Row 115 changes only which
node of a compressor holds the sum. The terms, the constant, the registers
and the rounding stage are the same logic in both designs, so with the same
contents of the input registers they give the same ``dot_z`` two cycles
later. This chaining of the lemmas through the registers is the argument
above and not part of the tool run.

The script runs three configurations, one for each accumulator width. No
other parameter reaches the cut trees, and zr_mimo_dot has no lane
parameter, so 4, 8 and 52 lanes use the same modules.

=========== =========== =============== ===================================
Tap table   Filter pair ``ACC_W``       Run
=========== =========== =============== ===================================
product     0 and 1     32              product, pair 0
test        0           33              test, pair 0
test        1           34              reference, pair 0
reference   0 and 1     34              reference, pair 0
=========== =========== =============== ===================================

A full run proves 52 lemmas in each of 6 runs (the product and the copy, 3
tables) in 445 s of wall time and 882 s of processor time, two runs of one
thread at a time, with 1.6 GB per run, measured on a shared machine. It is not part of ``make test``.
``make test-mutant-sum-sound`` applies a carry that drops its top bit to a
copy of zr_mimo_group and passes only when ABC finds a counterexample to a
group lemma, so run it after any change of the wrapper or the script.

Cover runs
----------

Each cover run uses the wrapper of its proof and reaches the traces below,
so the properties are not vacuous.

========================== ====================================================
Make target                Reached, with the step where given
========================== ====================================================
formal-upd-snap-cover      A read whose value changes in the cycle after a
                           snapshot (step 2), a sequence number of 2 (step 3)
formal-upd-coef-edge-cover A clipped ``delta``, a new tap clipped high and low
                           with ``delta`` in range, a clip caused by the
                           leakage and a leakage step without a clip, on both
                           parts (step 3)
formal-upd-coef-full-cover The same traces at coefficient 10 (step 3)
formal-csr-cover           A completed commit (step 57), an ``scmt`` marker on a
                           beat before the ``cmt`` beat, an accepted cancel, a
                           cancel after the ``scmt`` marker, a shadow write
                           while the marker is in flight, an arm in the cycle
                           after a completion, the first arm that the flight
                           lets through, a shadow write refused after an
                           early marker, every cause of the refusal
                           table, a reacquisition moved past a ``cmt`` beat,
                           and a commit that completes, a cancel and an
                           ``scmt`` beat with ``reacq``, each with ``mon_los``
                           high in every cycle since the arm
formal-fec-cover           The first index step (step 56), a commit marker
                           (step 59) and a reacquisition beat (step 56) at the
                           FEC port
========================== ====================================================

Limits
------

* The sizes are 4 lanes (and 8 lanes for one commit run and the tap
  saturation proof). The 52-lane build is not proved.
* The snapshot proofs use the test tap table only. The saturation proof
  runs two coefficients of the product table, one of which has the format
  of every tap of the reference table (``bw = 15``, ``d = 0``). The other
  82 coefficients are not run.
* The saturation proof cuts the slot products and starts from the stage-3
  sums, so the product and sum stages are covered by their widths only.
* The monitor inputs of zr_csr are free rather than driven by zr_mon, so
  the commit proof also covers loss-of-signal patterns that zr_mon cannot
  produce.
* ``dmap_sb`` comes back after 4 cycles, not after ``ZR_LAT_TOTAL``, so
  the proof covers an early marker and the commit flight, not the timing
  of the full block.
* The commit proof holds for the first 2^62 symbols (about 5.8 years) after
  each reset.
* The APB master is never reset, and the ``pprot`` input is free.
* The proofs check zr_csr and zr_upd separately. The path between them
  through zr_top is not part of any proof.
* The FEC proof shows order and continuity of the index and the valid bit.
  That each lane carries the symbol of its index is checked in simulation,
  by the lockstep comparison, not by a proof.
