Formal proofs
=============

Three units are proved with SymbiYosys at small sizes: the selection
controller, the peak limiter and the capture controller. Each proof has a
folder in ``dv/formal`` with a property wrapper and an ``.sby`` file. The
wrapper instantiates the unit unchanged, models the rule it checks from the
specification and holds the properties. ``make formal`` runs every proof in
``build/formal`` and fails on any proof that fails, errors, times out or
stays undecided.

Yosys reads the sources with ``read_slang`` and ``FORMAL`` defined. The
properties are immediate assertions for the proofs and concurrent assertions
for simulation, selected by ``ifdef FORMAL``. The first clock of every trace
is in reset. Induction lemmas name controller registers by hierarchical
reference. They are proved like the properties and only help the induction
close.

Results
-------

Run times are wall-clock times on a shared 8-core machine.

============  ====================  ============================  ===============  ==========
Proof         Unit                  Engine                        Depth            Result
============  ====================  ============================  ===============  ==========
select_ctrl   ``ozk_select_ctrl``   smtbmc bitwuzla, k-induction  unbounded, k=4   pass, 3 s
capture       ``ozk_obs_capture``   smtbmc yices, k-induction     unbounded, k=6   pass, 3 s
peak_limiter  ``ozk_peak_limiter``  smtbmc bitwuzla, k-induction  none             undecided
============  ====================  ============================  ===============  ==========

The peak limiter proof does not close. Its base case passes at depth 4 in
about a minute, but the induction step did not finish in 25 minutes with
bitwuzla or in about 20 minutes with yices, and ``abc pdr`` did not finish in 20
minutes either. The hard part is the clamp case, where the solver must show
that ``z_I^2 + z_Q^2 <= LIMg^2`` for components clamped to ``[-Q, Q]``.
Bitwuzla proves each half of that argument on its own, ``2 Q^2 <= LIMg^2``
for every 16-bit ``LIMg`` in 31 s and ``a^2 <= Q^2`` for ``|a| <= Q`` in
77 s, but not the combined query in 5 minutes. ``make formal`` therefore
fails on this proof, after its 20-minute limit, until it closes.

Selection controller
--------------------

The wrapper models the selection from the interface specification. It keeps
the expected tag, the pending target and the clocks since the arm, and it
applies a change on a strobe after the arm clock or in clock ``a + T + 1``
for a timeout ``T`` other than zero. Every input is free, except that the
timeout changes only while reset is asserted.

=========================  ================================================================
Property                   Statement
=========================  ================================================================
tag_follows_rules          ``o_sel`` equals the modelled tag in every clock
tag_changes_at_strobe      the tag changes only after a strobe presented while a change
                           was already pending, or after the timeout expired
ack_once                   ``o_ack`` is high exactly in the clock after each applied change
ack_pending_only           ``o_ack`` is raised only for a change that was pending
ack_clears                 after ``o_ack`` no change is pending unless a new arm came
same_clock_arm             an arm on the clock of a strobe does not take that strobe, so
                           the tag after it is the earlier pending target or the old tag
timeout_flag               ``o_timeout_hit`` is high exactly after a change applied by
                           the timeout
armed_flag                 ``o_armed`` equals the modelled pending flag
=========================  ================================================================

The lemmas state that the pending target matches the model and that the
controller's elapsed count is one less than the model's clock count while a
change with a timeout is pending. With them the proof closes at depth 4 for
all 32-bit timeouts.

Peak limiter
------------

The wrapper keeps the limit and valid history of the last 8 clocks. ``LIMg``
is the limit presented 5 clocks after the pair entered, which is 3 clocks
before the pair leaves. The pair, the valid bit and the limit are free in
every clock.

=====================  ==================================================================
Property               Statement
=====================  ==================================================================
within_limit_0, _1     a valid output sample of lane 0 or 1 has ``I^2 + Q^2 <= LIMg^2``
valid_latency          ``o_valid`` equals the input valid of 8 clocks before
zero_when_invalid      an invalid output pair is zero and has no guard pulse
=====================  ==================================================================

The squares are taken at 32 bits and summed at 33, which is exact for 16-bit
samples. A lemma equates the valid pipeline of the unit with the wrapper's.

Capture controller
------------------

The controller is instantiated with one chain, a 4-bit settle count and the
full 32-bit watchdog. Every input is free, including the ORx valid bit, the
tap, the playback index, the abort and the memory grants and read data, so
the ORx stream may stop forever at any clock. A capture is open from the
clock it is accepted (``i_start`` while ``o_busy`` is low) until it reports
done or fail or is aborted.

======================  =================================================================
Property                Statement
======================  =================================================================
done_or_fail_in_bound   an open capture raises ``o_cap_done`` or ``o_cap_fail`` no later
                        than ``CAP_WATCHDOG + 2`` clocks after its start clock
======================  =================================================================

The lemmas state that the state encoding is legal, that an active state
(arm, run or tail) belongs to an open capture, that the controller's clock
count is one less than the wrapper's, and that it never passes the latched
watchdog in an active state.

Assertions in simulation
------------------------

``make test-formal_sva`` builds the three wrappers with Verilator in one
testbench (``dv/formal/ozk_formal_sva_tb.sv``) and drives 2,000,000 clocks of
random stimulus from seed 7, with a reset every 20,000 clocks. Each segment
draws its own strobe rate, timeout, limit hold time and ORx pattern (always
valid, dropped for the whole segment, or random gaps). The capture memory is
modelled by its slot schedule. The test fails if any assertion fires, in the
wrappers or in the units, or if a property is never exercised.

Two properties are checked only in simulation:

* ``guard_idle_when_steady``: a pair whose limit is the same at the limiter
  input and at the guard never raises ``o_guard_hit``,
* ``one_outcome``: a capture never raises ``o_cap_done`` and ``o_cap_fail``
  in the same clock.

The second one fails. A reference capture (N = 1,024, tap valid on most
clocks) started with ``CAP_WATCHDOG`` = 514 ends on the clock the watchdog
expires, and both pulses are raised together 516 clocks after the start
clock. The completion branch and the watchdog branch of the controller are
not exclusive, so the same happens to an averaged or live capture whose last
decision falls on that clock. The test stays in the suite until this is
fixed.

Not proved
----------

* The peak limit, as stated above.
* That the tag travels with the pair through ``ozk_actuator``. Only the
  selection controller is proved, and the tag pipeline, the LUT bank read and
  the bypass choice are covered by the actuator testbench.
* The guard staying idle under a steady limit, which is checked in
  simulation only.
* The capture contents, repetition decisions and memory protocol. The
  capture proof covers only the completion bound.
* The concurrent assertions inside the RTL. ``read_slang`` drops assertions
  with implications without a warning, so only the wrapper properties are
  proved.
