Bank manager
============

The bank manager (``ozk_bank_mgr``) keeps the coefficient state of every
chain in one module. Per chain it holds the live selection, the state, owner
and theta-valid flag of each of the two banks, the trial state, and the
coefficient set theta that belongs to each bank. It is the only source of
selection changes and shadow writes for the actuators. The register block
and the job units (sequencer, solver, LUT generator) reach the banks only
through it.

Theta is stored as 32 complex FP32 coefficients per bank in two one-port
RAMs of ``CHAINS x 2 x 32`` words, one for the real parts and one for the
imaginary parts. Word ``chain*64 + bank*32 + coefficient`` holds coefficient
``coefficient`` of bank ``bank`` of chain ``chain``. Two 32-bit RAMs are used
instead of one 64-bit RAM, so a 32-bit APB write needs no read-modify-write.

Banks and selection
-------------------

Each bank is empty, loaded or committed (``bank_state_e``). After reset both
banks of every chain are empty and the chain is in bypass.

=========  ==================================================================
State      Meaning
=========  ==================================================================
empty      Holds nothing usable. Theta and LUT reads of the bank return zero.
loaded     Written since it was last emptied or committed, not verified.
committed  Passed a verification capture. Only a committed bank can be
           selected by a DPD enable.
=========  ==================================================================

The first shadow write into a bank, of a LUT entry or a theta word, makes it
loaded, whatever its state was. A commit makes it committed. A datapath
configuration write (branch delays and lags, coefficient map) accepted by the
register block empties both banks of the chain and clears their owners and
theta-valid flags, because a verified set no longer matches the new basis.

The manager also remembers which bank was committed most recently. That bank
is the one DPD enable selects, and the other bank is the shadow bank. Writes
from APB and from jobs go only to the shadow bank. While DPD is enabled the
live bank is always the most recently committed bank, so the shadow bank is
never live. After reset the shadow bank is bank 0.

The live selection (``sel_e``) is bypass, bank 0 or bank 1. It is bypass
after reset and stays bypass while no bank is committed. It changes only when
the actuator acknowledges a change that the manager armed, or at a commit.

Ownership
---------

Each bank has an owner (``owner_e``). The owner protects a load that has not
been used yet.

=====  ======================================================================
Owner  Set and cleared
=====  ======================================================================
none   After reset, after a commit, a release, a discard or a configuration
       write.
APB    Set by the first accepted APB LUT or theta write into the bank. Kept
       until a VERIFY job adopts the load, or software discards it.
job    Set when a job claims or adopts the shadow bank. Cleared by a release
       or a commit.
=====  ======================================================================

A job claim for a new set is refused while the shadow bank holds an APB load,
so a timer TRACK never overwrites a load that software has not verified yet.
An APB write or discard is refused while the shadow bank is owned by a job.

Theta-valid flag
----------------

Each bank has a theta-valid flag. It is set only by ``BANK_OP_BUILT``, which
the LUT generator issues after it has written every entry of the shadow bank
from that bank's theta. Every write into the bank clears it (LUT entry or
theta word, from APB or from a job), as do a discard and a configuration
write. A TRACK job starts from the live theta, so the sequencer refuses TRACK
while the live bank's flag is clear.

Shadow write window
-------------------

A shadow write (LUT entry or theta word, from APB or from a job) is accepted
only while the chain's shadow window is open, which is when all of these
hold:

* no trial is armed, running or rolling back,
* no enable or disable change is armed by the manager,
* the actuator has no change pending (``o_armed`` low) and its selection
  equals the target selection (see Arming),
* the actuator is not draining (``o_drain`` low, the ``ACT_LATENCY + 4``
  clocks after a flip during which pairs tagged with the old selection are
  still in the pipeline).

Because the shadow bank is never the live bank and is never selected while
the window is open, no write reaches a bank that a pair in flight uses.

A LUT write is checked against the window in the clock it is accepted and is
then registered, so ``o_lut_wr`` comes from a flop and the write lands in the
actuator one clock later. No path runs from an APB or job port into the LUT
storage within one clock. The window cannot close on the bank in between,
because ``o_arm`` is held low in the clock the registered write is presented,
and an arm was already impossible in the clock of acceptance (the window
requires the actuator selection to equal the target). Theta writes are not
registered, because the theta RAMs sit inside the manager.

Arming
------

For each chain the manager keeps a target selection. In order of priority it
is the candidate during a trial, the live selection while a trial rolls back,
the requested selection of an armed enable or disable, bypass while the job
that owns the chain holds ``i_job_bypass`` high, and the live selection
otherwise. A job uses ``i_job_bypass`` to play its signal through the
actuator in bypass, and the chain returns to its live selection when the job
lowers it. It raises ``o_arm``
for one clock with ``o_arm_sel`` set to the target when the actuator has no
change pending (``o_armed`` low) and its selection (``o_live_sel``) differs
from the target. It raises it while a change is pending only when the pending
change no longer matches the target. This happens after ``BANK_OP_ABORT``,
or when a job lowers ``i_job_bypass`` before the flip to bypass, and it
replaces the pending change at the actuator. A change is complete when
the actuator has no change pending and its selection equals the target.
No arm is raised in the clock a registered LUT write is presented.

After ``BANK_OP_STOP`` the chain is stopping until its trial is idle again.
While it stops, a pending change is not replaced but withdrawn
(``o_withdraw`` for one clock), and every arm is raised with ``o_arm_now``
so that the actuator applies it in the next clock without a strobe.

Trial, commit and rollback
--------------------------

A candidate goes live only through a trial. The sequencer claims the shadow
bank, fills it (LUT generator and solver, or an APB load adopted by VERIFY),
then requests the trial. The manager arms the candidate bank on the actuator.
When the actuator acknowledges the flip the trial is running, and the
sequencer takes the verification capture.

If the candidate wins, the sequencer commits. The candidate becomes committed,
live and most recently committed, and its owner is cleared. The previous live
bank keeps its state, so it stays committed and becomes the rollback copy in
the shadow position until the next write into it.

If the candidate loses, the sequencer requests a rollback. The manager arms
the previous live selection (a bank or bypass) and logs ``ERR_NOT_BETTER``
with the chain and ``PHASE_DECIDE``. The trial state is rolling until the
actuator acknowledges the flip back, and the chain may return to traffic only
when the trial state is idle again. The candidate stays loaded and owned by
the job until the job releases it.

``BANK_OP_ABORT`` withdraws a trial that has not flipped yet by arming the
live selection again in place of the candidate, and rolls back a trial that
has flipped. Both wait for a frame strobe, or for ``STROBE_TIMEOUT`` clocks
without one. The trial unit uses it to return to the live set between the
segments of a pooled TRACK and for a low-drive rollback.

``BANK_OP_STOP`` ends a trial without waiting for a strobe, and the sequencer
sends it when a job is aborted. A candidate that is armed and not applied is
withdrawn at the actuator, so the selection never changes. A candidate that
has been applied, or a rollback that still waits for its strobe, is flipped
back to the live selection by an arm that applies in the next clock. If the
actuator applies the candidate in the clock the withdraw reaches it, the
apply wins and the flip back follows at once. The trial is rolling until the
live selection is in force again, and it is idle at the latest in the sixth
clock after the request. The candidate keeps its state (loaded) and its
owner (the job) until the job releases it, like a rolled-back candidate, and
the live set and its theta are not touched. Neither opcode logs anything,
because the sequencer logs ``ERR_ABORTED``.

=========  ===============================================================
Trial      Meaning
=========  ===============================================================
idle       No trial. The live selection is in force.
armed      The candidate is armed on the actuator and has not flipped.
running    The candidate is the actuator's selection. Commit or rollback.
rolling    The previous selection is armed again, or the candidate is being
           withdrawn, and the previous selection is not in force yet.
=========  ===============================================================

DPD enable and disable
----------------------

Software writes ``CH_CTRL.DPD_EN``. An enable arms the most recently committed
bank and a disable arms bypass. The live selection changes when the actuator
acknowledges the flip. Writing the value that is already in force arms
nothing. An enable with no committed bank is refused with
``ERR_NO_COMMITTED`` and the chain stays in bypass.

An enable or disable written while a job owns the chain, while a trial is not
idle, or while another enable or disable is armed is held. A later write
replaces the held value. The held value is applied as soon as the job has
ended (including any rollback), the trial is idle and no change is armed, so
it is the final selection of the chain. A held enable that finds no committed
bank when it is applied is dropped and ``ERR_NO_COMMITTED`` is logged with
``PHASE_IDLE``. A held value is not applied in the clock of a configuration
write to its chain, which empties both banks, so it is applied one clock
later against the emptied banks.

Job-side ports
--------------

Job requests use one opcode port. A request is presented for one clock with
its chain and is answered on the next clock by ``o_job_op_done`` with
``o_job_op_ok`` and, for a claim or adoption, the bank index. A refused
request changes nothing.

================  ==================================================================  =========================================
Opcode            Accepted when                                                        Effect
================  ==================================================================  =========================================
BANK_OP_CLAIM     trial idle, shadow bank not owned by APB                             shadow bank owned by the job
BANK_OP_ADOPT     trial idle, shadow bank loaded and owned by APB                      shadow bank owned by the job
BANK_OP_BUILT     shadow bank owned by the job                                         theta-valid flag of the shadow bank set
BANK_OP_TRIAL     trial idle, shadow window open, shadow bank loaded and job-owned    candidate armed, trial armed
BANK_OP_COMMIT    trial running                                                        candidate committed and live, trial idle
BANK_OP_ROLLBACK  trial running                                                        live selection armed, trial rolling, log
BANK_OP_ABORT     always                                                               withdraw or roll back any trial
BANK_OP_RELEASE   trial idle                                                           job ownership of both banks cleared
BANK_OP_STOP      always                                                               withdraw or roll back any trial at once
================  ==================================================================  =========================================

A claim or adoption in the same clock as an accepted APB write, discard or
configuration write to the same chain is refused, so the APB access wins.

The job's LUT write stream (``i_job_lut_wr``) and theta writes must only be
issued while the chain's shadow bank is owned by the job and
``shadow_open`` is high. A job-side write that breaks this rule is dropped and
flagged by an assertion. The ``bank`` field of ``i_job_lut_wr`` is ignored,
because the manager always writes the shadow bank. Once a job owns a chain,
nothing but that job can close the shadow window, so the sequencer checks
``shadow_open`` once before it starts the LUT generator.

The theta port is shared by the solver and the LUT generator and is granted
in the clock it is requested unless the register block uses the RAM in that
clock. The register block never uses it in two consecutive clocks. Read data
returns on the clock after the grant. A job may read either bank of any chain
at any time. Reading an empty bank returns zero.

Ports
-----

Parameters are ``CHAINS`` and ``BRANCHES``. Per-chain ports are arrays
indexed by chain.

=======================  =====  ======================  ================================================
Port                     Dir    Type                    Description
=======================  =====  ======================  ================================================
i_clk                    in     1                       clock
i_rst_n                  in     1                       synchronous reset, active low
o_arm                    out    CHAINS                  arm a change, one clock, to actuator ``i_arm``
o_arm_sel                out    CHAINS x sel_e          selection armed, to actuator ``i_arm_sel``
o_arm_now                out    CHAINS                  the arm applies in the next clock, to actuator ``i_arm_now``
o_withdraw               out    CHAINS                  withdraw the pending change, one clock, to actuator ``i_withdraw``
i_ack                    in     CHAINS                  actuator ``o_ack``, flip applied
i_live_sel               in     CHAINS x sel_e          actuator ``o_live_sel``
i_armed                  in     CHAINS                  actuator ``o_armed``
i_drain                  in     CHAINS                  actuator ``o_drain``
o_lut_wr                 out    CHAINS x lut_write_t    registered shadow LUT writes, to actuator ``i_lut_wr``
i_apb_lut_wr             in     lut_write_t             accepted APB LUT write, bank field ignored
i_apb_lut_chain          in     CHAIN_W                 chain of the APB LUT write
i_apb_theta_req          in     1                       APB theta access, one clock
i_apb_theta_we           in     1                       write (accepted by the register block)
i_apb_theta_chain        in     CHAIN_W                 chain
i_apb_theta_bank         in     1                       bank
i_apb_theta_coeff        in     COEFF_W                 coefficient
i_apb_theta_imag         in     1                       imaginary part
i_apb_theta_wdata        in     32                      FP32 word
o_apb_theta_rdata        out    32                      read data, the clock after the request
i_enable_wr              in     1                       DPD enable or disable written
i_enable_chain           in     CHAIN_W                 chain
i_enable_value           in     1                       1 enable, 0 disable
i_discard                in     1                       discard the shadow bank (accepted)
i_config_clear           in     1                       configuration write accepted, empty both banks
i_config_chain           in     CHAIN_W                 chain of the discard or configuration write
o_status                 out    CHAINS x bank_status_t  per-chain status, below
o_log                    out    log_entry_t             log entry towards the register block
i_job_busy               in     1                       a job runs
i_job_chain              in     CHAIN_W                 chain the running job owns
i_job_bypass             in     1                       hold the job's chain in bypass
i_job_op                 in     bank_op_e               job request, one clock
i_job_op_chain           in     CHAIN_W                 chain of the request
o_job_op_done            out    1                       answer, the clock after the request
o_job_op_ok              out    1                       request accepted
o_job_op_bank            out    1                       shadow bank index
i_job_lut_wr             in     lut_write_t             LUT generator write stream, bank field ignored
i_job_lut_chain          in     CHAIN_W                 chain of the stream
i_job_theta_req          in     1                       theta access
i_job_theta_we           in     1                       write
i_job_theta_chain        in     CHAIN_W                 chain
i_job_theta_bank         in     1                       bank
i_job_theta_coeff        in     COEFF_W                 coefficient
i_job_theta_wdata        in     cfp32_t                 coefficient, real and imaginary FP32
o_job_theta_gnt          out    1                       request taken this clock
o_job_theta_rvalid       out    1                       read data valid, the clock after the grant
o_job_theta_rdata        out    cfp32_t                 read data
=======================  =====  ======================  ================================================

Status
~~~~~~

``bank_status_t`` carries the state software sees in ``CH_STATUS`` and the
conditions the register block and the sequencer check.

==============  ============================================================
Field           Meaning
==============  ============================================================
live            live selection
state           state of bank 0 and bank 1
owner           owner of bank 0 and bank 1
trial           trial state
theta_valid     theta-valid flag of bank 0 and bank 1
shadow          shadow bank index
shadow_open     shadow window open
change_armed    a change of selection is armed, pending at the actuator, or not yet raised
hold_valid      an enable or disable is held
hold_enable     value of the held request
dpd_enabled     selection the chain settles on outside jobs is a bank
config_open     a configuration write would be accepted now
enable_refused  an enable written now would be refused
store_err       outcome of an APB shadow write or discard now
==============  ============================================================

``config_open`` is high when the live selection is bypass, no job owns the
chain, the trial is idle, no change is armed or pending at the actuator, and
the actuator is not draining. ``store_err`` is ``ERR_NONE`` when an APB write
into the shadow bank would be accepted, ``ERR_OWNED_STORE`` when the shadow
bank is owned by a job, and ``ERR_REFUSED_WRITE`` when the shadow window is
closed. ``dpd_enabled`` follows the held request if there is one, otherwise
the armed change, otherwise the live selection.

Assertions
----------

The module checks these properties in simulation:

* a pending trial candidate is never replaced by another arm,
* a withdraw is raised only while a stopping chain has a change pending,
  and never with an arm,
* a stopping chain is rolling, its bank states and live selection do not
  change, and its trial is idle again within six clocks of the request,
* per chain at most one change is outstanding,
* an arm onto a bank outside a trial targets a committed bank,
* a commit is accepted only in the running trial state,
* a LUT write is accepted only with the shadow window open and is steered
  to the shadow bank,
* no registered LUT write reaches a bank that is the actuator's selection, or
  while the actuator has a change pending or is draining, or in a clock in
  which an arm is raised,
* the live bank is always committed and is the most recently committed bank.
