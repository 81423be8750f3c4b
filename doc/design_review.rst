Design review
=============

Each finding below is a case that the architecture failed in a design
review, with its fix and the test or run that shows the fix. A test named
here is a make target (``make test-NAME``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A commit at a symbol inside a beat (``S = 52 x 100000 + 7``) was
       dropped as misaligned, and the shadow bank stayed locked.
     - high
     - Any ``S`` is accepted. The marker carries the lane offset and
       symbol-domain units switch per lane on the marked beat. Done, cancel
       and reset all unlock the bank.
     - csr-commit (offsets 0, 1, 7, 51), top-commit, top-lock-format
   * - A tap preload took effect 10 to 14 beats after ``S``.
     - high
     - An early copy of the marker loads the preload so that lanes ``o`` and
       up of beat ``S`` multiply with it, and the distribution registers
       hold the old taps for the lanes below ``o``.
     - upd-l8-test, mimo-l8-ref, top-lock-preload
   * - A one-bit tap epoch accepted stale updates after two events.
     - high
     - The epoch is a 5-bit counter, which cannot wrap within the 13-cycle
       loop.
     - upd-l8-test, top-lock-reacq
   * - The fine timing phase saturated at every wrap of the synthesizer word.
     - high
     - tau and the coarse phase keep integer turns inside zr_tr. Only the
       port word is reduced.
     - tr-l8, top-lock-ppm
   * - The coarse phase was subtracted before its samples reached the Farrow.
     - medium
     - The compensation delay is the programmed loop delay plus the fixed
       latency from the ADC port to the Farrow.
     - tr-l8 (interval committed to 160)
   * - Settings loaded once per unit were used at several stages, so an
       ``m`` change from 8 to 1 scaled an 8-lane sum by 1.
     - medium
     - A setting used at several stages travels with the beat as a per-lane
       select. zr_upd scales each lane's term by its own ``m`` and ``k``.
     - upd-l8-test, top-lock-mkf
   * - A sample-domain switch at sample ``2S`` mixed settings in symbols
       ``S`` to ``S+4``.
     - medium
     - Sample-domain settings switch at sample ``2S - 10`` less the filters'
       look-back. See the second review, case 2, for the symbols before
       ``S``.
     - fe-l8
   * - The update-lane mapping broke at 4 lanes and left samples out of every
       update window at 52 lanes.
     - medium
     - Slot ``i`` reads lane ``round(i (L-1) / (U-1))``. An ``m`` above the
       slot count is refused with PSLVERR.
     - err-l4, err-l8, err-l52, csr-pslverr
   * - The feedback loop needed about 20 cycles with binary adder trees.
     - high
     - Carry-save trees with one carry-propagate add per sum, and fixed
       gather and distribution stages. The budget is 15 cycles.
     - top-latency (15 cycles at 8 lanes)
   * - The layout plan could not fit the flow, even unit by unit.
     - high
     - The layout takes a unit's repeated tile where the unit is too large,
       and the lane-count paths are budgeted by fixed register stages.
     - ``make pnr`` (Synthesis and static timing, Layout): zr_csr and 11
       tiles are laid out and pass. The other runs have no figure
   * - The shifted update path drifted upwards and froze low-width taps.
     - medium
     - Symmetric rounding of the update term and of the leakage.
     - upd-l4-test, upd-l8-test
   * - A Y reinit by time-reversed conjugate inverted the dispersion
       compensation.
     - medium
     - The Y filters are built from the X filters and their DC gains, which
       keeps the common dispersion (zr_upd chapter, Y reinit).
     - upd-reinit-l8-ref (on a chirped pulse the Y to X response ratio is
       flat within 0.0005 rad, the time-reversed conjugate spreads 2.4 rad),
       upd-reinit-l8-test, upd-reinit-l4-test, top-lock-sing,
       top-lock-sing-cd

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Reacquisition on loss of signal restarts the loops while only noise
       is present, so the equalizer trains on noise until light returns.
     - high
     - While loss of signal is asserted, the taps are held at the start set,
       zr_tr, zr_foe and zr_cpr are held cleared and the ladder stays in CMA.
       They are released together when the input power has returned, with
       hysteresis.
     - top-lock-los-long, top-lock-los-short (a loss longer and shorter than
       the assertion count, recovery checked on the FEC port), csr-regs
       (``reacq`` on every beat, across a commit beat), mon-l4, mon-l8
       (thresholds and counts)
   * - A front-end or timing commit processes symbols ``S-10`` to ``S-1``
       from samples of both settings.
     - high
     - With the skew filter of zr_fe the mixed symbols were ``S-13`` to
       ``S-1``. The main path now switches at ``Q = 2S + 12``, and a
       32-sample dual path of zr_fe and zr_tr computes the samples from
       ``P = 2S - 14`` under the new settings. zr_win builds the windows of
       symbols ``S`` to ``S + 12`` from it, and lanes from the commit offset
       take a second window on the commit beat. Loop settings switch at the
       first beat from ``Q`` on.
     - top-fe-mixed and its variants (-skew, -gs, -tr, -edge, -close,
       -sym), fe-mixed-model, fe-l4, fe-l8, tr-l4, tr-l8, win-l4, win-l8
   * - A Y reinit in progress overwrites a later preload or reacquisition.
     - medium
     - Reacquisition and a preload commit cancel a running or pending reinit
       and restart its hold-off. In its write cycle the reinit ranks below
       both.
     - upd-reinit-l8-test, upd-reinit-l4-test (events 0 to 64 cycles after
       the request), top-lock-reinit-pre, top-lock-reinit-reacq (a preload and a
       reacquisition landing during a reinit), mon-l4, mon-l8 (hold-off
       restart and dropped block on both events)
   * - A cancel between the sample-domain marker and the commit marker left
       zr_fe and zr_tr switched and the rest not.
     - medium
     - The cancel window closes when the first marker of either kind is set.
       A later cancel is refused with PSLVERR and the commit completes.
     - csr-cancel, csr-cancel-l4
   * - At 100 ppm the fine timing phase saturates once the synthesizer path
       exceeds about 48 cycles.
     - high
     - The coarse word leads tau by the integrator's rate times the total
       compensation delay.
     - tr-l8 (100 ppm at the 52-lane rate with a delay of 64 cycles). The
       longest supported delay is 64 cycles

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A singularity found just before a preload or reacquisition still
       rewrote Y after it. zr_upd wrote the event from its early copy of the
       sideband, zr_mon saw the restart 14 cycles later, after its request,
       and the request was accepted.
     - high
     - The singularity estimator of zr_mon also takes each restart from the
       input sideband, one cycle before zr_upd writes it. A restart beat on
       ``mimo_*`` up to 19 cycles after the block's last beat drops the
       request, so it is neither output nor counted. From 20 cycles on, the
       event is written after the request and cancels the reinit.
     - mon-l4, mon-l8 (restarts on ``csr_sb`` at every cycle from 30
       before to 2 after a request), top-review-sing-pre and
       top-review-sing-reacq (a preload and a REACQ at every offset from 2
       cycles before to 33 after the block)
   * - A commit of ``MON_LLR.GAIN`` reached the LLRs one to two SNR blocks
       after ``S``, because each block copied the gain at its first beat.
     - high
     - The gain switches with the commit marker and is applied to the last
       SNR. zr_mon outputs the scale at the old and at the new gain, and
       zr_dmap takes the new one for the lanes of the commit beat from its
       offset.
     - mon-l4, mon-l8, dmap-l4, dmap-l8 (scale per lane on commit beats),
       top-review-gain (symbols ``S - 52`` to ``S + 52`` against old-only and
       new-only runs)
   * - A commit that lowers ``RUNG_BEATS`` below the beat count of the
       running rung (2,048 to 1,024 at beat 1,500 of rung 0), or turns the
       ladder on again from 0, stalls the step ladder for about 65,000 beats
       if the rung ends only when its count equals ``R``.
     - medium
     - The rung ends on the first valid beat whose count is at or above
       ``R`` (zr_err chapter, Step ladder), so the lowered rung ends on the
       next valid beat. While ``R`` is 0 both counts hold, so a ladder
       turned on again resumes on the rung where it was turned off.
     - err-l4, err-l8, err-l52 (``R`` from 40 to 10 on beat 31 of rung 0,
       ``R`` = 0, ``R`` from 0 to 8 on rung 2, ``R`` = 3 after a preload,
       each checked on ``err_rung``), err-model-l4, err-model-l8,
       top-review-ladder
   * - The slip threshold of zr_cpr switched at the first beat from the
       sample-domain switch point, not at ``S``. With ``S`` at offset 30 of
       a 52-lane beat, slips of symbols ``S+2`` to ``S+21`` were still
       judged with the old threshold, and with offset 3, symbols ``S-3`` to
       ``S-1`` with the new one.
     - medium
     - The threshold is taken from the ``cmt`` marker and carried per group
       to the slip stage. Group ``n`` of the commit beat uses the new value
       when ``4n >= off``, so a slip reported at ``cpr_slip_idx >= S`` is
       judged with the new threshold and one reported below ``S`` with the
       old one. A group that holds ``S`` but starts before it keeps the old
       threshold, because the group is the unit of the count.
     - cpr-l4, cpr-l8 (a threshold of 200 committed on the first lane, the
       second lane and the last lane of the group that slips, and on the
       next group), top-review-slip (a slip just before and just after
       ``S``)

Review of the closure changes
-----------------------------

The regear of zr_foe, the gear of the timing loop, the slip count behind
carrier lock, the fixes of the third review and a change of the RDE error
weighting were reviewed as a proposal, from the unit chapters and without
the RTL, before their RTL was written. The table gives each finding and
what was done with it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A regear of zr_foe at every switch of the mode ladder to RDE also
       fires after a preload, a format commit and a Y reinit, none of which
       changes the frequency. The settled step is then replaced by one
       block's angle (about 27 MHz off at 52 lanes and 18 dB), and on
       ``conv-qpsk`` inside the convergence window of target 3.
     - medium
     - zr_foe regears only at the first RDE beat after a reset or a
       reacquisition, from ``err_rde`` and ``err_sb`` of zr_err.
     - foe-l4, foe-l8 (regear case), top-lock-format, ``make measure-foe``
   * - ``mon_eq_lock`` as the regear source rises in the middle of CMA
       (after about 768 beats at ``EQ_THR`` 26), so later CMA blocks stay in
       the estimate, and the lock itself is measured behind zr_foe.
     - medium
     - Not used as the source.
     - Not applicable
   * - A CMA block already in the CORDIC at the regear lands 32 cycles
       later and sets the step at full weight.
     - medium
     - Every block and CORDIC result in flight is dropped at the regear, as
       at a reacquisition.
     - foe-l4, foe-l8
   * - The regear beat is undefined without a CMA phase, after commits
       that move the CMA length, on invalid beats and when a late flag meets
       a reacquisition.
     - low
     - The flag is made per beat by zr_err, and a reacquisition in the 4
       cycles before cancels a stale flag.
     - foe-l4, foe-l8
   * - At 8 lanes and 10 dB the settled step wanders by about 10 MHz rms
       with ``alpha`` 10, whatever the gear does, so a short window can
       miss 5 MHz on noise alone.
     - medium
     - The residual is defined as the mean over the second half of a
       70,000-beat run. It is met on every channel at 52 lanes and on 22 of
       23 at 8 lanes (Measured results).
     - ``make measure-foe``
   * - Raising both timing-loop shifts by 2 halves the loop damping and
       leaves the integral part of the noise bandwidth, so the jitter target
       of 0.03 dB is missed.
     - medium
     - The gear raises ``ki`` by more than ``kp`` (offsets 3 and 6 at the
       review, reset offsets 4 and 7 in this release).
     - tr-l4, tr-l8, top-lock-gear, ``make measure-jitter``
   * - The timing lock and the gear offsets need a defined sampling point.
     - low
     - ``mon_tim_lock`` is sampled with ``kp`` and ``ki`` of the beat, and
       the offsets are loop settings that switch with them.
     - tr-l4, tr-l8, top-lock-gear
   * - Slips counted only while the live carrier lock is held read about 0
       on ``awgn-10`` against 23 quadrant changes, and a burst of true slips
       silences the count.
     - medium
     - ``CNT_SLIP`` and the SLIP cause count from the first rising carrier
       lock after a reset or reacquisition, whatever the lock does later.
       The count of net quadrant changes was not made and is listed.
     - csr-regs, top-lock-slip, ``make measure-ber``
   * - The backward window of the singularity request must cover a
       restart written from cycle ``r - 14`` to ``r - 1``, and dropping the
       request in zr_upd alone still counts ``CNT_SING`` and raises SING.
     - medium
     - zr_mon takes the restart from the input sideband (third review,
       first row).
     - mon-l4, mon-l8, top-review-sing-pre, top-review-sing-reacq
   * - The new gain reaches a scale only at ``t + 2`` for a commit in cycle
       ``t``, and one scale port cannot carry the old and the new gain on
       one beat.
     - high
     - zr_mon outputs the scale at the old and at the new gain (third
       review, second row).
     - mon-l4, mon-l8, dmap-l4, dmap-l8, top-review-gain
   * - With ``RUNG_BEATS`` at 0 the rung count runs to 15, so a ladder
       turned on again has no effect until the next restart.
     - medium
     - Both counts hold while ``RUNG_BEATS`` is 0.
     - err-l4, err-l8, err-l52, top-review-ladder
   * - A threshold that switches at the group that holds ``S`` still judges
       symbols ``S - 3`` to ``S - 1`` with the new value.
     - medium
     - A group takes the new threshold only when its first symbol is at or
       after ``S``.
     - cpr-l4, cpr-l8, top-review-slip
   * - A weight of the RDE error by ring must fit the one spare cycle of the
       update loop, keep the margin of target 3, and must not feed measured
       ring statistics back into the thresholds.
     - medium
     - Half weight on the outer 16QAM ring in RDE, through the rounding
       shift of stage 5 with no multiplier, setting or statistic, kept the
       loop at 15 cycles and target 3, and closed 0.1 to 0.2 dB of the BER
       gap. It cost three 8-lane outcome tests 0.1 to 0.3 dB of output SNR,
       so it was taken out again and the design keeps weight 1.
     - ``make measure-bound``, top-lock-mkf, top-lock-mrot, top-lock-phase

Review of the commit spacing
----------------------------

Two ``scmt`` markers closer than the dual path could serve were kept apart
only by the shadow-bank lock, which ends when the marker comes back on
``dmap_sb``. A proposal to refuse arms for 16 beats after a ``cmt`` beat was
reviewed before the RTL of zr_csr was changed, and the findings below
replaced it with a minimum commit flight of ``ZR_LAT_TOTAL`` cycles.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the marker back on ``dmap_sb`` 4 cycles after the ``cmt`` beat
       (zr_csr alone), the bank unlocks while zr_tr still samples
       ``csr_tr_*`` (cycle ``c1 + 19`` at 4 lanes) and zr_upd loads the
       preload (``c1 + 14``), so an ``FE_CTRL``, ``TR_CTRL`` or tap write in
       ``c1 + 5`` reaches the first commit. A refusal of arms alone does not
       close this.
     - medium
     - The commit completes at the later of the marker's return and
       ``ZR_LAT_TOTAL`` cycles after the ``cmt`` beat, which in the full
       block is the same edge. The arm refusal of the proposal was dropped,
       so the refusal table keeps "a commit is in flight" as its only cause.
     - csr-commit, csr-commit-l4 (marker back after 4 cycles, a setting and
       a tap write refused, the arm at ``c1 + ZR_LAT_TOTAL`` refused and
       the one a cycle later taken), formal-csr-commit
   * - State that spans more than 12 cycles does not close by induction at
       a proof depth of 12, so the new properties fail in the step case
       from states that cannot be reached.
     - medium
     - Lemmas tie the flight counter, the returned marker, the last ``cmt``
       beat and the last ``S`` to the wrapper, and the proof closes at
       depth 12.
     - formal-csr-commit, formal-csr-commit-l8
   * - No check tied the spacing to what the dual path needs, so a wrong
       constant would pass every check.
     - low
     - ``a_space_need`` in the proof and ``a_dual_free`` in ``zr_csr_chk``,
       which the zr_csr unit bench binds, require an ``scmt`` at least
       ``ZR_LAT_TR + 3`` beats after the last ``cmt`` beat. The flight is
       ``ZR_LAT_TOTAL`` of ``zr_params.vh``, which the C model takes from
       the generated header. The top-level benches do not bind
       ``zr_csr_chk``.
     - formal-csr-commit, csr-commit
   * - A host that waits for LOCKED to fall could still see an arm refused,
       with no status bit to say when to retry.
     - low
     - Gone with the first row: LOCKED stays high for the whole flight.
     - csr-commit-l4
   * - The proposal gave an odd ``P2 - P1`` (it is always even), kept a
       sentence of the register chapter that its rule broke, and its
       outcome table had no row for an ``S`` on the next beat.
     - low
     - The interface specification gives the figures of the flight rule
       and the outcome of ``S = I + L``, which the lead refuses.
     - csr-pslverr, csr-commit (lead refusals)
   * - The derivation left out the alternate window that zr_upd holds for
       the ``cmt`` beat.
     - low
     - Listed under Spacing of commits. The next ``cmt`` comes at least
       ``ZR_LAT_TOTAL + 4`` beats later.
     - formal-csr-commit (``a_space_beat``)
