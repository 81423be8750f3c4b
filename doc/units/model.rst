Reference model
===============

The reference model is a bit-accurate C model of the whole block, built as
the shared library ``build/model/libzr_model.so``. The testbench calls it over
DPI-C and compares the FEC port, the synthesizer port, ``irq`` and the tap
register with the RTL in every cycle. Python reaches the same library
through ``dv/model/zr_model.py``.

The model is written from the interface specification, the register chapter
and the unit chapters, never from the RTL. Each unit has its own source file
and keeps the state that its chapter describes. The top level moves every
port between the units once per rising edge, so each unit sees exactly what
the RTL unit would see on its input ports in that cycle.

=========================== ===============================================
File                        Contents
=========================== ===============================================
``zr_model.c``              API, reset synchronizer, cycle orchestration,
                            tracing
``zr_model_csr.c``          APB registers, shadow bank, commit sequencer,
                            counters and interrupt
``zr_model_fe.c``           zr_fe
``zr_model_tr.c``           zr_tr
``zr_model_win.c``          zr_win
``zr_model_mimo.c``         zr_mimo with its tap distribution
``zr_model_err.c``          zr_err and the update-slot map
``zr_model_upd.c``          zr_upd
``zr_model_back.c``         zr_foe, zr_cpr and zr_dmap
``zr_model_mon.c``          zr_mon
``zr_model_reinit.c``       The Y reinit engine of zr_upd
``zr_model_eval.c``         Equalizer loop alone, replayed from a record
                            (tap search)
``zr_model_util.c``         Rounding, saturation, delay lines, tracing
``zr_model_int.h``          Internal declarations
=========================== ===============================================

Building
--------

``make model`` builds the library with ``gcc -O2 -fPIC``. Before it compiles,
the build turns the localparams of ``zr_params.vh`` and ``zr_cfg.vh`` into
``build/model/zr_params_gen.h``. A parameter that depends on the lane count
becomes a macro of the lane count (``ZR_UPD_LANES_L(lanes)``), because the
lane count is chosen when you create a model. Latencies, field widths and
reset values therefore always follow the include files.

Interface
---------

The functions below are declared in ``dv/model/zr_model.h``.

======================= =======================================================
Function                Effect
======================= =======================================================
``zr_model_new``        Creates a model for 4 to 52 lanes (a multiple of 4)
                        and an 84-entry tap-width table. Returns NULL for a
                        lane count or table it cannot take.
``zr_model_reset``      Puts the model into the state it has while ``rst_n``
                        is low.
``zr_model_step``       Models one rising edge of ``clk`` with ``rst_n`` high.
                        It takes the ADC beat on the port before the edge and
                        returns the outputs as they stand after the edge.
``zr_model_apb``        Completes one APB transfer at the edge that the next
                        ``zr_model_step`` models. Returns PSLVERR and PRDATA.
``zr_model_free``       Releases the model.
======================= =======================================================

Three further functions are exported for debugging and are not part of the
fixed header. They show internal ports as they stand after the last step.

=========================== ====================================================
Function                    Returns
=========================== ====================================================
``zr_model_probe_sb``       The sideband on ``csr_sb``, ``fe_sb``, ``tr_sb``,
                            ``win_sb``, ``mimo_sb``, ``err_sb`` or ``dmap_sb``,
                            named by ``"csr"``, ``"fe"`` and so on
``zr_model_probe_mimo``     The equalizer output and the epoch of every lane on
                            ``mimo_*`` and ``mimo_ep``, and ``vld``
``zr_model_probe_tr``       ``tr_fine`` and ``tr_sat``, and ``vld``
=========================== ====================================================

Cycle convention
----------------

Call ``zr_model_reset`` while ``rst_n`` is low, then ``zr_model_step`` once
for every rising edge after ``rst_n`` rises. The first two edges only release
the reset synchronizer. At the third edge zr_csr leaves reset, ``pready``
rises and the valid bit of the input sideband rises. The ADC beat that you
pass to the fourth call is therefore beat 0, with symbol index 0.

=========================================== ======================
Event                                       Call of zr_model_step
=========================================== ======================
First APB transfer that can complete        4 and later
ADC beat 0 (symbol index 0)                 4
``fec_vld`` rises with ``fec_idx`` = 0      ``ZR_LAT_TOTAL`` + 3
=========================================== ======================

The ADC beat given to call ``n`` is on the port in cycle ``n - 1`` and
leaves the FEC port ``ZR_LAT_TOTAL`` cycles later, in the output of call
``n + ZR_LAT_TOTAL - 1``. ``ZR_LAT_TOTAL`` depends on the lane count through
``ZR_LAT_CPR``. It is 53 at 4 lanes, 47 at 8 lanes and 42 at 52 lanes.

A call of ``zr_model_apb`` models the access phase that ends at the coming
edge. A read returns the value that the register holds in that access phase,
so it sees every earlier edge but not the coming one. A write and its side
effects (commands, the latched high words, status bits) take effect at the
coming edge, as the register chapter specifies. Only one transfer can end at
an edge, so call ``zr_model_apb`` at most once before each step. A second
call replaces the first and prints a warning. A call made before the fourth
step returns 0 and is dropped, because ``pready`` is still low.

Tracing
-------

Set ``ZR_MODEL_TRACE`` to a beat number or a range ``FIRST:LAST`` to print,
for each beat in that range, what every unit shows on its output port, with
the cycle number (the count of ``zr_model_step`` calls) and the sideband.
Tap register contents are printed in the cycles in which a traced beat is on
``mimo_*`` or ``err_*``, and the timing loop state (``e``, ``P``, ``D``,
``tau``, ``I``, ``C`` and ``Ca``) in the cycle in which a traced beat updates
the loop. Set ``ZR_MODEL_TRACE_APB`` to 1 to print every APB transfer with
the cycle of its edge, the data and PSLVERR. The trace goes to standard
error, or to the file named by ``ZR_MODEL_TRACE_FILE``. For example, to look
at beats 100 to 102 of a lockstep test::

   ZR_MODEL_TRACE=100:102 make test-top-lock-noise

Python wrapper
--------------

``zr_model.py`` loads the library with ctypes. ``Model(lanes, bw, d)``
creates a model, and its methods ``reset``, ``step``, ``read`` and ``write``
map onto the C functions, and ``sideband`` and ``mimo`` wrap the probes.
``read_tap_table`` reads a tap-width include file into the ``bw`` and ``d``
lists. Set ``ZR_MODEL_LIB`` or pass ``lib=`` to use
a library other than ``build/model/libzr_model.so``.

Self-test
---------

=========================== ==================================================
Make target                 What it checks
=========================== ==================================================
``test-model-selftest``     At 4 and 8 lanes with the reference tap table,
                            and at 8 lanes with ``zr_taps_test.vh``:

                            * the reset value of every register that
                              ``doc/registers.rst`` gives a value for (the
                              tables are parsed from the chapter), the input
                              index and refused transfers
                            * a snapshot, a tap window read, and a saturating
                              host write counted in ``CNT_TAP_SAT``
                            * a preload commit that is refused when too close,
                              then completes with the interrupt and the
                              preloaded taps, and the lane epochs of a preload
                              at a mid-beat offset
                            * the markers of commits at offsets 0, 1, 7 and
                              ``L - 1`` and their arrival at ``dmap_sb``
                              ``ZR_LAT_TOTAL`` cycles later, a NEXT arm and
                              a cancel
                            * a reacquisition reaching the tap epoch 12 cycles
                              after ``csr_sb``
                            * some hundred cycles of random ADC beats with a
                              continuous ``fec_idx``, ``fec_vld`` that never
                              falls, and hard bits and LLRs in range
=========================== ==================================================

The self-test checks the model against the documents and against its own
invariants. It does not replace the lockstep comparison with the RTL.

Readings of the specification
-----------------------------

Where the documents leave room, the model makes the choices below. If the
RTL differs on one of them, first check which reading the unit chapter
intends.

* A write to ``CMT_CTRL`` with both ARM and CANCEL set is refused and changes
  no status bit.
* REACQ written at the edge at which an earlier REACQ is placed on a beat
  starts a new reacquisition on the next beat.
* The spike copy in zr_upd is loaded by a delayed sideband with ``vld`` and
  ``cmt`` high. ``scmt`` alone does not load it.
* In zr_tr, the reacquisition clear and its strobe take effect at the edge
  that ends the loop-stage cycle of the marked beat, like a loop update.
* The switch beat of loop settings in zr_fe and zr_tr is the beat that
  follows a marked beat in the stream, whether or not it is valid.

Not modelled
------------

Every unit of ``zr_top`` is modelled, zr_mon, the Y reinit and the
front-end corrections with their dual path included. The model holds
two-state values only, so X propagation is seen in the RTL simulation
alone.
