Formal proofs
=============

Four properties of the block are proved with SymbiYosys at small sizes.

- The host sees tap snapshots that are never torn.
- A commit moves the settings atomically on the symbol index that the host
  names.
- The host port refuses exactly the transfers that the register chapter
  lists.
- The FEC port delivers a beat in every cycle with the index in order.

Each proof wraps the unchanged RTL in a top-level module under
``dv/formal`` that drives every input freely, keeps its own copies of the
state it checks against, and asserts one expression per property. Yosys
reads the RTL with the ``read_slang`` front end, with ``ZR_CFG_LANES`` = 4
(8 for one commit run) and the include path ``rtl/include``. Every proof
uses the ``smtbmc`` engine with yices and closes by k-induction, so it holds
for traces of any length. Three cover runs with the same wrappers show that
the properties are not vacuous.

Running the proofs
------------------

You run a proof with ``make formal-NAME``, or with ``make
test-formal-NAME``, which prints ``TEST PASS`` at the end. Every proof is in ``make test``. The work
folder of a proof is ``build/formal/NAME``, and the sby output is kept in
``build/formal/NAME.log``. A proof passes only when sby reports ``PASS``. A
failed, undecided or timed-out run (limit 900 s, set by ``FORMAL_TIMEOUT``)
fails the target.

===================== ==================== ===== ===== ===== ==============
Make target           Sby file and task    Lanes Mode  Depth Run time alone
===================== ==================== ===== ===== ===== ==============
formal-upd-snap-host  upd_snap host        4     prove 3     45 to 70 s
formal-upd-snap       upd_snap upd         4     prove 3     75 to 90 s
formal-upd-snap-cover upd_snap upd_cover   4     cover 8     70 to 80 s
formal-csr-commit     csr_commit commit    4     prove 12    90 to 100 s
formal-csr-commit-l8  csr_commit commit_l8 8     prove 12    80 to 100 s
formal-csr-cover      csr_commit cover     4     cover 30    10 to 15 s
formal-fec            fec prove_l4         4     prove 96    about 90 s
formal-fec-cover      fec cover_l4         4     cover 140   about 90 s
===================== ==================== ===== ===== ===== ==============

The times are for one proof at a time on an otherwise idle machine. With
two proofs sharing two cores, ``formal-csr-commit`` and ``formal-upd-snap``
each took about 270 s, and with the Y reinit engine in the model
``formal-upd-snap`` took 110 s. The zr_upd proofs use the non-uniform test
tap table (``ZR_CFG_TAPS_TEST``), which exercises every shift from 0 to 15.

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

Commit atomicity
----------------

The commit proof runs on zr_csr. The APB4 master is free within the
protocol: ``psel`` is low in the first cycle, ``penable`` rises only in the
cycle after a setup phase, an access phase repeats while ``pready`` is low,
and ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` hold from setup to the
end of the access. The master is not reset, so an access phase that spans a
reset completes after it. The readout inputs are free. ``dmap_sb`` is
``csr_sb`` delayed by 4 cycles in the wrapper, with the delay stages reset.
The design waits for the marker whatever the delay, so 4 is used in place of
``ZR_LAT_TOTAL`` to keep the proof small.

The wrapper counts the beats on ``csr_sb`` (index ``I`` of the beat shown in
the current cycle, stepping by ``L`` on every valid beat), keeps its own copy
of ``S`` from accepted writes to ``CMT_IDX_LO`` and ``CMT_IDX_HI`` (with
``pstrb``) and from arms with NEXT, and follows each commit from the access
edge of an accepted arm until the edge that ends the cycle in which
``dmap_sb`` shows the ``cmt`` marker, or until an accepted cancel. In the
table this interval is called open. The sample index is ``P = 2S - 14``.

================= ============================================================
Property          Statement
================= ============================================================
a_settings_hold   Every ``csr_*`` setting output equals its value at the arm
                  while the commit is open and in the cycle after it
                  completes.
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
================= ============================================================

Together, ``a_cmt_place`` and ``a_done_once`` show that every completed
commit set exactly one ``cmt`` marker, on the beat that holds ``S``.
``a_tap_read`` and ``a_snap_pulse`` connect the snapshot proof to the APB
port.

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
================= ============================================================

The induction closes at depth 96, above the 4-lane latency from the APB port
to the FEC port, with no lemma. The proof assumes that the index stays below
2^62 (``m_index_range``), as the commit proof does. A planted fault that clears the valid bit
of a reacquisition beat in zr_win, applied to a copy of the RTL, fails
``a_idx_step`` at step 57. The same properties run in simulation as the
concurrent assertions on ``fec_vld`` and ``fec_idx`` in ``zr_top_chk``,
which the top-level testbench binds into zr_top, together with the fixed
sideband delay of each unit.

Cover runs
----------

Each cover run uses the wrapper of its proof and reaches the traces below,
so the properties are not vacuous.

========================= =====================================================
Make target               Reached, with the step where given
========================= =====================================================
formal-upd-snap-cover     A read whose value changes in the cycle after a
                          snapshot (step 2), a sequence number of 2 (step 3)
formal-csr-cover          A completed commit (step 10), an ``scmt`` marker on a
                          beat before the ``cmt`` beat, an accepted cancel, a
                          cancel after the ``scmt`` marker, a shadow write
                          while the marker is in flight, an arm in the cycle
                          after a completion, every cause of the refusal table
formal-fec-cover          The first index step (step 56), a commit marker
                          (step 59) and a reacquisition beat (step 56) at the
                          FEC port
========================= =====================================================

Limits
------

* The sizes are 4 lanes (and 8 lanes for the commit proof). The 52-lane
  build is not proved.
* The zr_upd proofs use the test tap table only. The reference table has
  ``bw = 15`` for every tap and is not run.
* ``dmap_sb`` comes back after 4 cycles, not after ``ZR_LAT_TOTAL``.
* The commit proof holds for the first 2^62 symbols (about 5.8 years) after
  each reset.
* The APB master is never reset, and the ``pprot`` input is free.
* The proofs check zr_csr and zr_upd separately. The path between them
  through zr_top is not part of any proof.
* The FEC proof shows order and continuity of the index and the valid bit.
  That each lane carries the symbol of its index is checked in simulation,
  by the lockstep comparison, not by a proof.
