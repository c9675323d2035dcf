Formal proofs
=============

SymbiYosys proves four parts of the block: the selection controller, bank-swap
atomicity across the actuator and the bank manager, the peak limiter and the
capture controller. Each part has a folder in ``dv/formal`` with a property
wrapper and an ``.sby`` file. The wrapper instantiates the RTL unchanged,
models the rule it checks from the specification and holds the properties.
``make formal`` runs every proof in ``build/formal`` one after another, prints
one line per proof with its depth and run time, and fails on any proof that
fails, errors, stays undecided or runs past ``FORMAL_TIMEOUT`` (600 s per
proof). ``make formal-<proof>`` runs one proof.

Yosys reads the sources with ``read_slang`` and ``FORMAL`` defined. The
properties are immediate assertions for the proofs and concurrent assertions
for simulation, selected by ``ifdef FORMAL``. The first clock of every trace
is in reset. Induction lemmas name RTL registers by hierarchical reference.
They are proved like the properties and only help the induction close.

Results
-------

Every proof is unbounded. The run times below come from one ``make formal``
run (276 s in all) on a shared 8-core machine whose load average was between
19 and 21. An earlier run of the proofs at a load average near 30 took 903 s,
with ``peak_square_bound`` at 421 s. Process time is the CPU time of the
solvers, whose base case and induction run in parallel.

=================  ======================  ============================  =====  =================  ========  ============
Proof              Unit                    Engine                        Depth  Size               Run time  Process time
=================  ======================  ============================  =====  =================  ========  ============
select_ctrl        ``ozk_select_ctrl``     smtbmc bitwuzla, k-induction  k=4    32-bit timeout     2 s       1 s
bank_swap          ``ozk_actuator`` and    abc pdr                       none   1 chain,           17 s      15 s
                   ``ozk_bank_mgr``                                             2 branches
peak_square_bound  arithmetic lemma        smtbmc bitwuzla, k-induction  k=1    16-bit samples     142 s     156 s
peak_clamp_factor  ``ozk_peak_limiter``    smtbmc bitwuzla, k-induction  k=4    16-bit samples     72 s      85 s
peak_passed        ``ozk_peak_limiter``    smtbmc bitwuzla, k-induction  k=4    16-bit samples     11 s      10 s
peak_clamped       ``ozk_peak_limiter``    smtbmc bitwuzla, k-induction  k=4    16-bit samples     27 s      28 s
capture            ``ozk_obs_capture``     smtbmc yices, k-induction     k=6    1 chain,           3 s       1 s
                                                                                32-bit watchdog
capture_outcome    ``ozk_obs_capture``     smtbmc yices, k-induction     k=6    1 chain,           2 s       1 s
                                                                                32-bit watchdog
=================  ======================  ============================  =====  =================  ========  ============

Depth is the induction length of a k-induction proof. ``abc pdr`` needs none,
because it builds its own inductive invariant.

Selection controller
--------------------

The wrapper models the selection from the interface specification. It keeps
the expected tag, the pending target, the immediate flag and the clocks since
the arm. A pending change applies on a strobe after the arm clock, in the
clock after an arm with ``i_arm_now``, or in clock ``a + T + 1`` for a
timeout ``T`` other than zero. A withdraw (``i_withdraw``) drops a pending
change, except when the change applies in the same clock or a new arm arrives
in it. Every input is free, ``i_arm_now`` and ``i_withdraw`` included, except
that the timeout changes only while reset is asserted.

=========================  ================================================================
Property                   Statement
=========================  ================================================================
tag_follows_rules          ``o_sel`` equals the modelled tag in every clock
tag_changes_at_strobe      the tag changes only after a strobe presented while a change
                           was already pending, after an immediate arm, or after the
                           timeout expired
ack_once                   ``o_ack`` is high exactly in the clock after each applied change
ack_pending_only           ``o_ack`` is raised only for a change that was pending
ack_clears                 after ``o_ack`` no change is pending unless a new arm came
same_clock_arm             an arm on the clock of a strobe does not take that strobe, so
                           the tag after it is the earlier pending target or the old tag
timeout_flag               ``o_timeout_hit`` is high exactly after a change applied by
                           the timeout
armed_flag                 ``o_armed`` equals the modelled pending flag
withdraw_keeps_tag         a withdraw in a clock where no change applies leaves ``o_sel``
                           unchanged and raises no ``o_ack``
withdraw_clears            after a withdraw without an arm in the same clock no change is
                           pending
now_applies_next           an arm with ``i_arm_now`` applies in the next clock, so two
                           clocks after the arm ``o_ack`` is high, ``o_timeout_hit`` is low
                           and ``o_sel`` is the armed target
=========================  ================================================================

The lemmas state that the pending target and the immediate flag match the
model and that the controller's elapsed count is one less than the model's
clock count while a change with a timeout is pending. With them the proof
closes at depth 4 for all 32-bit timeouts.

Bank swap
---------

The wrapper connects one ``ozk_actuator`` and one ``ozk_bank_mgr`` with
``CHAINS`` = 1, as ``ozk_dpd`` connects them. The actuator contains the
selection controller and carries the tag of each pair down its pipeline. It
is built with 2 branches so that the two branch reads can be compared, and
with its shipped pipeline, because the drain count of the selection
controller is derived from ``ACT_LATENCY`` (28 clocks). The datapath does not
reach any property and Yosys removes it, so the proof holds the selection
controller, the tag pipeline, the read-bank choice of each branch and the
control state of the bank manager. The wrapper keeps its own copy of the tag
of the pair in every stage, taken from the live selection at stage 1 and
shifted to stage 28.

The register block and the sequencer are not part of the proof. They are
replaced by the checks they make before a request reaches the bank manager,
because the bank manager takes APB stores as already checked. One APB write
commits per clock.

===========================  ==================================================================
Request                      Passed to the bank manager when
===========================  ==================================================================
APB LUT write                ``store_err`` is ``ERR_NONE``
``CH_CTRL`` write            the enable is not refused, and a set ``DISCARD`` bit finds
                             ``store_err`` at ``ERR_NONE`` and no job running
configuration write          ``config_open`` is set
job bank operation           a job runs on the chain
job LUT write                a job runs, owns the shadow bank and the shadow bank is open
===========================  ==================================================================

Everything else is free: valid bits, slot strobes and the playback source,
the strobe timeout (any 32-bit value, changing in any clock), DPD enable
values, the start and end of jobs, bypass requests and every bank operation.
The bank operation may be ``BANK_OP_STOP`` in any clock of a job, and the
withdraw and immediate arm it raises drive the actuator as in ``ozk_dpd``.
The theta windows are tied off, because their writes change the bank state
in the same way as LUT writes and carry no selection.

=================  ==========================================================================
Property           Statement
=================  ==========================================================================
write_idle_bank    a LUT write from the bank manager never names the bank of the live
                   selection or of the pair in any stage from 2 to 28
tag_carried        the actuator's tag in stages 2 to 19 is the tag the pair took at stage 1
read_own_tag       both branches read the bank named by the tag of the pair in the read
                   stage (stage 10)
bypass_own_tag     the bypass choice at stage 19 follows the pair's own tag
live_committed     the live selection of the bank manager is bypass or a committed bank
=================  ==========================================================================

Together these give the invariant of the requirements. Every LUT read of a
pair happens in one stage with that pair's tag, the bypass choice uses the
same tag, and no write reaches the bank while the pair is in flight, so no
output pair mixes two banks, a bank with bypass, or two versions of one
bank. No lemmas are needed, because ``abc pdr`` finds the invariant
itself.

The proved RTL contains the withdraw of an armed trial and the immediate
flip back that ABORT raises through ``BANK_OP_STOP``, and the LUT write
registered at the bank manager output.

Peak limiter
------------

The limit is proved on the unit at its full 16-bit sample width and for every
16-bit limit. ``LIMg`` is the limit presented 5 clocks after the pair
entered, which is 3 clocks before the pair leaves. The valid bit and the
limit are free in every clock.

The property concerns only the guard stage, because the guard compares the
exact power with ``LIMg^2``, so the rounding of the scale upstream does not
matter. The register that feeds the guard (``z5_r``, the scaled pair) is
therefore cut and driven free in every clock, which removes the scale path
from the model and covers any pair that can reach the guard. A pair the
guard passes leaves unchanged, and the wrapper checks it through the squares
it took of the guard input, carried with the pair to the output. Squaring the
output again would make the solver match two multipliers of different
clocks. A pair the guard clamps has both parts within ``[-Q, Q]``, with ``Q``
the clamp bound derived from ``LIMg``, so its power is at most
``2 Q^2 <= LIMg^2``. One induction over the whole argument did not finish in
20 minutes, so it is split into four proofs. The first two are lemmas that
the last two assume, and neither lemma depends on them.

=================  ==================================================================
Proof              Statement
=================  ==================================================================
peak_square_bound  for every 16-bit sample ``a`` and 16-bit bound ``Q`` with
                   ``-Q <= a <= Q``, ``a^2 <= Q^2``, on free inputs
peak_clamp_factor  for a valid output pair, ``2 Q^2 <= LIMg^2``, where ``Q`` is the
                   bound the guard derived from ``LIMg``
peak_passed        the properties of passed pairs below
peak_clamped       the properties of clamped pairs below
=================  ==================================================================

The proofs on the wrapper assume the square bound for the four output parts
and, except ``peak_clamp_factor`` itself, the clamp factor for valid pairs. The limit property of a lane is the conjunction of its passed and its
clamped half.

========================  ==================================================================
Property                  Statement
========================  ==================================================================
pass_within_limit_0, _1   a valid output sample of lane 0 or 1 that the guard passed equals
                          the guard input and has ``I^2 + Q^2 <= LIMg^2``
clamp_within_limit_0, _1  a valid output sample that the guard clamped has
                          ``I^2 + Q^2 <= LIMg^2``
clamp_box_0, _1           a clamped output sample has both parts within ``[-Q, Q]``
guard_decision_0, _1      the guard clamps a pair exactly when its power exceeds ``LIMg^2``
valid_latency             ``o_valid`` equals the input valid of 8 clocks before
zero_when_invalid         an invalid output pair is zero and has no guard pulse
========================  ==================================================================

The squares are taken at 32 bits and summed at 33, which is exact for 16-bit
samples. A lemma of ``peak_passed`` equates the valid pipeline of the unit
with the wrapper's.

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
one_outcome             a capture never raises ``o_cap_done`` and ``o_cap_fail`` in the
                        same clock (proof ``capture_outcome``)
======================  =================================================================

The lemmas state that the state encoding is legal, that an active state
(arm, run or tail) belongs to an open capture, that the controller's clock
count is one less than the wrapper's, and that it never passes the latched
watchdog in an active state.

Assertions in simulation
------------------------

``make test-formal_sva`` builds the four wrappers with Verilator in one
testbench (``dv/formal/ozk_formal_sva_tb.sv``) and drives 2,000,000 clocks of
random stimulus from seed 7, with a reset every 20,000 clocks. Each segment
draws its own strobe rate, timeout, limit hold time and ORx pattern (always
valid, dropped for the whole segment, or random gaps). The capture memory is
modelled by its slot schedule, and the bank-swap wrapper applies the same
register-block and sequencer checks as in its proof. The selection wrapper
draws ``i_arm_now`` in one arm of five and a withdraw as often as an arm, and
the bank operations of the bank-swap wrapper include ``BANK_OP_STOP``. Every
property of the proofs is a concurrent assertion there, together with the
lemmas of the selection proof and the RTL's own assertions. The lemmas of the
other proofs are not. The test fails if any assertion fires, in the wrappers
or in the units, or if a property is never exercised. Among the counts it
prints, the withdraws that dropped a pending change and the immediate arms
must each be non-zero, in the selection wrapper and in the bank-swap wrapper.

One property is checked only in simulation. A pair whose limit is the same
at the limiter input and at the guard never raises ``o_guard_hit``
(``guard_idle_when_steady``).

Not proved
----------

* The register block and the sequencer. The bank-swap wrapper copies their
  checks from ``ozk_regs``, ``ozk_regs_chain`` and the bank manager's own
  assertions on the job ports, and no proof shows that they make them.
* Bank-swap atomicity with more than one chain.
* The guard staying idle under a steady limit, which is checked in
  simulation only.
* The capture contents, repetition decisions and memory protocol. The
  capture proof covers only the completion bound.
* The concurrent assertions inside the RTL. ``read_slang`` drops them without
  a warning, so only the wrapper properties are proved.
