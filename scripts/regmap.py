# register map data for the C header
G = []  # global registers: (offset, name, summary, fields)
def reg(lst, off, name, summary, fields):
    lst.append((off, name, summary, fields))

reg(G,0x000,"ID","Block identifier.",[(31,0,"ID","RO","0x4F5A4450","Reads 0x4F5A4450.")])
reg(G,0x004,"BUILD","Build parameters.",[
 (3,0,"BUILD","RO","build","0 Macro, 1 Small-cell."),
 (7,4,"CHAINS","RO","build","Number of chains (4 or 2)."),
 (15,8,"BRANCHES","RO","build","LUT branches per chain (12 or 1)."),
 (23,16,"ORX_WIDTH","RO","build","ORx port sample width (14 or 10).")])
reg(G,0x010,"IRQ_STATUS","Interrupt status.",[
 (0,0,"JOB_DONE","W1C","0","A job ended without error."),
 (1,1,"JOB_ERROR","W1C","0","A job ended with an error or was aborted."),
 (2,2,"NMSE_ALARM","W1C","0","A monitored NMSE exceeded NMSE_ALARM."),
 (3,3,"LOG_OVERFLOW","W1C","0","An error log entry was dropped because the log was full.")])
reg(G,0x014,"IRQ_ENABLE","Interrupt enable, same bit positions as IRQ_STATUS.",[
 (3,0,"ENABLE","RW","0","o_irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.")])
reg(G,0x020,"JOB_CMD","Job command. Reads return zero.",[
 (2,0,"JOB","WO","0","Job code (job_e): 1 REF_CAPTURE, 2 IDENTIFY, 3 TRACK, 4 MONITOR, 5 VERIFY, 7 ABORT."),
 (5,4,"CHAIN","WO","0","Chain the job works on. Ignored for ABORT."),
 (8,8,"USE_REF","WO","0","IDENTIFY uses the REF already loaded for this chain instead of capturing its own."),
 (9,9,"SLOT_START","WO","0","The job's own capture of REF starts at the next valid pair with a slot strobe instead of the next valid pair.")])
reg(G,0x024,"JOB_STATUS","State of the running job, or of the last one when idle.",[
 (0,0,"BUSY","RO","0","A job runs."),
 (6,4,"JOB","RO","0","Job code."),
 (9,8,"CHAIN","RO","0","Chain."),
 (15,12,"PHASE","RO","0","Phase (phase_e)."),
 (20,16,"RESULT","RO","0","Error code of the last job that ended (err_e), 0 on success and while a job runs."),
 (27,24,"ITERATION","RO","0","ILC iteration in progress.")])
reg(G,0x028,"JOB_CLOCKS","Clocks since the running job started, or the length of the last job.",[
 (31,0,"CLOCKS","RO","0","Clock count.")])
reg(G,0x030,"ILC_CTRL","ILC control, latched at job start.",[
 (3,0,"ITERATIONS","RW","8","Iterations K, 1 to 15."),
 (4,4,"GAIN_LAW","RW","0","0 linear law, 1 instantaneous-gain law."),
 (5,5,"AUTO_STEP","RW","0","1 sets the step to 2 g/(Jmin+Jmax) from the measured gains, g the init gain."),
 (6,6,"ALIGN_FIXED","RW","0","1 makes IDENTIFY use the programmed CH_ALIGN_* values, 0 makes it estimate the alignment."),
 (10,8,"LOG2_L","RW","4","Repetitions averaged per capture, L = 2^LOG2_L, 0 to 6."),
 (15,12,"LOG2_N","RW","13","Capture length, N = 2^LOG2_N samples, 10 to 13.")])
reg(G,0x034,"ILC_STEP","Learning step of the instantaneous-gain law.",[
 (15,0,"STEP","RW","0x2000","Step beta of the instantaneous-gain law, unsigned Q3.13 (1.0 is 0x2000). The linear-law step gamma is the chain's CH_ALIGN_STEP.")])
reg(G,0x038,"ILC_RHO","Divergence factor.",[
 (15,0,"RHO","RW","0x2000","Divergence factor rho, unsigned Q4.12 (1.0 is 0x1000).")])
reg(G,0x03C,"ILC_INIT_GAIN","Initial input scale.",[
 (15,0,"INIT_GAIN","RW","0x2000","1/gavg for u1 = yd/gavg, unsigned Q3.13 (1.0 is 0x2000).")])
reg(G,0x040,"ILC_AMP_THRESHOLD","Amplitude threshold of the gain law and of the loop gain extremes.",[
 (15,0,"THRESHOLD","RW","0x0400","Magnitude, LSB of a sample. The gain law falls back to the linear law below it, and the gain extremes leave out samples below it.")])
reg(G,0x044,"ILC_PA_MAX","Largest PA input magnitude played.",[
 (15,0,"PA_MAX","RW","0x7FFF","Magnitude, LSB of a sample.")])
reg(G,0x04C,"TRACK_AMP_THRESHOLD","Amplitude threshold of Small-cell tracking, no effect in the Macro build.",[
 (15,0,"THRESHOLD","RW","0x0400","Magnitude, LSB of a sample. Samples below it are left out of the tracking update.")])
reg(G,0x050,"CAP_CTRL","Observation control.",[
 (1,0,"ORX_SELECT","RW","0","Chain driven on o_orx_sel while no job steers the ORx.")])
reg(G,0x054,"CAP_SETTLE","ORx settle time after steering.",[
 (15,0,"SETTLE","RW","0x0100","Clocks.")])
reg(G,0x058,"CAP_WATCHDOG","Capture watchdog.",[
 (31,0,"WATCHDOG","RW","0x00100000","Clocks a capture may take before it fails.")])
reg(G,0x05C,"CAP_REJECT_LIMIT","Rejected repetitions allowed per capture.",[
 (7,0,"LIMIT","RW","0x10","Repetitions.")])
reg(G,0x060,"CAP_BLANK_THRESHOLD","Blanking threshold of the observation checks.",[
 (31,0,"THRESHOLD","RW","0x00001000","Repetition energy below which it counts as blanked.")])
reg(G,0x064,"CAP_SLIP_COHERENCE","Coherence threshold of the slip check.",[
 (15,0,"COHERENCE","RW","0x4000","Coherence of the largest of the three slip lags, unsigned Q1.15, below which the slip check does not decide.")])
reg(G,0x068,"CAP_WINDOW_PAGE","Capture window page.",[
 (2,0,"MEM","RW","0","Memory shown in the capture window (cap_mem_e): 0 REF, 1 PLAY0, 2 PLAY1, 3 OBS0, 4 OBS1."),
 (8,8,"PAGE","RW","0","Sample index bit 12 of the window.")])
reg(G,0x06C,"CAP_SEARCH_WINDOW","Delay search window of the alignment estimate.",[
 (9,0,"START","RW","1","First lag searched."),
 (24,16,"LAGS","RW","128","Number of lags searched, 1 to 256.")])
reg(G,0x070,"SOLVER_LOADING","Diagonal loading of the solver.",[
 (31,0,"LOADING","RW","0x358637BD","FP32, default 1.0e-6.")])
reg(G,0x074,"SOLVER_COND_LIMIT","Condition limit of the solver.",[
 (31,0,"LIMIT","RW","0x4A095440","FP32 in the units of the pivot-ratio estimate, default 2.25e6.")])
reg(G,0x078,"SOLVER_NORM_LIMIT","Coefficient norm limit of the solver.",[
 (31,0,"LIMIT","RW","0x42800000","FP32, limit of the norm in the balanced basis, default 64.0.")])
reg(G,0x07C,"TRACK_MU","Tracking step.",[
 (31,0,"MU","RW","0x3F000000","FP32, default 0.5.")])
reg(G,0x080,"MARGIN","Commit margin.",[
 (15,0,"MARGIN","RW","0x1425","M = 10^(margin/10) as unsigned Q4.12 (0x1425 is 1 dB). A candidate commits when NMSE_cand x M <= NMSE_live.")])
reg(G,0x084,"STROBE_TIMEOUT","Strobe timeout of armed changes, all chains.",[
 (31,0,"TIMEOUT","RW","0x00096000","Clocks after an arm before the change is applied without a strobe, 0 disables.")])
reg(G,0x088,"TIMER_INTERVAL","Interval of automatic jobs.",[
 (31,0,"INTERVAL","RW","0x00EA6000","Clocks between two automatic visits, 0 stops the visits.")])
reg(G,0x08C,"AUTO_CTRL","Automatic tracking and monitoring.",[
 (0,0,"TRACK","RW","0","Run TRACK on the visited chain."),
 (1,1,"MONITOR","RW","0","Run MONITOR on the visited chain."),
 (11,8,"CHAINS","RW","all","Chains visited in turn. Bits of absent chains read zero.")])
reg(G,0x090,"NMSE_ALARM","NMSE alarm threshold.",[
 (31,0,"THRESHOLD","RW","0x3C23D70A","FP32 ratio, default 0.01 (-20 dB).")])
reg(G,0x094,"PEAK_TOLERANCE","Lowest verified peak of a candidate.",[
 (15,0,"FLOOR","RW","0x8000","Fraction of the live bank's verified peak power, unsigned Q0.16 (0x8000 is -3 dB). A candidate whose verified peak power is below it is rolled back with ERR_LOW_DRIVE. 0 accepts any drive.")])
reg(G,0x098,"CAP_REJECTS","Repetitions rejected in the running or last capture, by reason. Cleared when a capture starts, each count saturates at 255.",[
 (7,0,"OVERRANGE","RO","0","Repetitions with a valid ORx pair flagged overrange."),
 (15,8,"GAP","RO","0","Repetitions with a gap in ORx valid."),
 (23,16,"BLANKING","RO","0","Repetitions with a 256-sample block below CAP_BLANK_THRESHOLD."),
 (31,24,"SLIP","RO","0","Repetitions rejected as a delay slip.")])
reg(G,0x09C,"CORR_SAT_COUNT","Samples of the last correlator run with at least one saturated column. Cleared when a run starts.",[
 (15,0,"COUNT","RO","0","Saturating count, stops at 65535. Reads zero in the Small-cell build.")])
reg(G,0x0A0,"LOG_STATUS","Error log status.",[
 (4,0,"COUNT","RO","0","Entries held, 0 to 16."),
 (8,8,"OVERFLOW","W1C","0","An entry was dropped because the log was full.")])
reg(G,0x0A4,"LOG_DATA","Oldest error log entry. A read removes it.",[
 (4,0,"CODE","RO","0","Error code (err_e)."),
 (9,8,"CHAIN","RO","0","Chain."),
 (15,12,"PHASE","RO","0","Job phase (phase_e) when the error was logged."),
 (31,31,"VALID","RO","0","1 when an entry was returned, 0 when the log was empty.")])

C = []
reg(C,0x00,"CH_CTRL","Chain control.",[
 (0,0,"DPD_EN","RW","0","1 enables DPD onto the most recently committed bank, 0 selects bypass. Reads the selection the chain settles on."),
 (1,1,"DISCARD","WO","0","1 empties the shadow bank and clears its owner and theta-valid flag. Reads 0.")])
reg(C,0x04,"CH_STATUS","Chain status.",[
 (1,0,"LIVE","RO","0","Live selection (sel_e): 0 bypass, 1 bank 0, 2 bank 1."),
 (3,2,"SELECTION","RO","0","Selection of the pair at the actuator input stage (sel_e)."),
 (5,4,"BANK0_STATE","RO","0","Bank 0 state (bank_state_e): 0 empty, 1 loaded, 2 committed."),
 (7,6,"BANK1_STATE","RO","0","Bank 1 state."),
 (9,8,"BANK0_OWNER","RO","0","Bank 0 owner (owner_e): 0 none, 1 APB, 2 job."),
 (11,10,"BANK1_OWNER","RO","0","Bank 1 owner."),
 (13,12,"TRIAL","RO","0","Trial state (trial_e): 0 idle, 1 armed, 2 running, 3 rolling."),
 (14,14,"SHADOW","RO","0","Shadow bank index."),
 (15,15,"ARMED","RO","0","A change of selection is pending."),
 (16,16,"DRAIN","RO","0","The actuator drains pairs of the previous selection."),
 (17,17,"THETA_VALID0","RO","0","Bank 0 LUT was built from its theta."),
 (18,18,"THETA_VALID1","RO","0","Bank 1 LUT was built from its theta."),
 (19,19,"HOLD","RO","0","An enable or disable is held."),
 (20,20,"HOLD_ENABLE","RO","0","Value of the held enable or disable, 0 while HOLD is clear."),
 (21,21,"JOB","RO","0","A job owns the chain."),
 (22,22,"SLOPE_VALID0","RO","0","Bank 0 holds a complete slope table (Small-cell build, 0 in the Macro build)."),
 (23,23,"SLOPE_VALID1","RO","0","Bank 1 holds a complete slope table (Small-cell build, 0 in the Macro build).")])
reg(C,0x08,"CH_PEAK_LIMIT","Peak limit.",[
 (15,0,"LIMIT","RW","0x7FFF","Output magnitude limit, LSB of a sample.")])
reg(C,0x0C,"CH_GUARD_COUNT","Pairs clipped by the guard stage.",[
 (31,0,"COUNT","WC","0","Valid pairs clipped by the guard stage, saturating.")])
reg(C,0x10,"CH_TIMEOUT_COUNT","Changes applied after the strobe timeout.",[
 (31,0,"COUNT","WC","0","Selection changes applied on the strobe timeout, saturating.")])
reg(C,0x14,"CH_LUT_SAT_COUNT","LUT entries saturated by the LUT generator or bin fitter.",[
 (31,0,"COUNT","WC","0","LUT entries saturated by the LUT generator or nodes saturated by the bin fitter, saturating.")])
reg(C,0x20,"CH_ALIGN_DELAY","Integer loop delay.",[
 (9,0,"DELAY","RW","0","Delay in samples."),
 (31,31,"KNOWN","RW","0","Alignment is known. IDENTIFY measures it unless ILC_CTRL.ALIGN_FIXED is set.")])
reg(C,0x24,"CH_ALIGN_FRAC","Fractional loop delay.",[
 (15,0,"FRAC","RW","0","Fraction of a sample, unsigned Q0.16.")])
reg(C,0x28,"CH_ALIGN_GAIN_I","Observation gain, real part.",[
 (23,0,"GAIN_I","RW","0","Signed, in the observation unit format.")])
reg(C,0x2C,"CH_ALIGN_GAIN_Q","Observation gain, imaginary part.",[
 (23,0,"GAIN_Q","RW","0","Signed, in the observation unit format.")])
reg(C,0x30,"CH_ALIGN_STEP","Learning step measured for the chain.",[
 (15,0,"STEP","RW","0","Linear-law step gamma, unsigned Q3.13, as ILC_STEP.")])
reg(C,0x34,"CH_LOOP_GAIN","Loop gain extremes of the last alignment estimate.",[
 (15,0,"JMIN","RO","0","Smallest normalized loop gain Jmin, unsigned Q4.12."),
 (31,16,"JMAX","RO","0","Largest normalized loop gain Jmax, unsigned Q4.12.")])
reg(C,0x40,"CH_NMSE_LIVE_ERR","Error norm of the live set.",[(31,0,"NORM","RO","0","FP32.")])
reg(C,0x44,"CH_NMSE_LIVE_REF","Reference norm of the live set.",[(31,0,"NORM","RO","0","FP32.")])
reg(C,0x48,"CH_NMSE_CAND_ERR","Error norm of the candidate.",[(31,0,"NORM","RO","0","FP32.")])
reg(C,0x4C,"CH_NMSE_CAND_REF","Reference norm of the candidate.",[(31,0,"NORM","RO","0","FP32.")])
reg(C,0x50,"CH_NOISE_ENERGY","ORx noise energy per sample.",[
 (31,0,"ENERGY","RO","0","ORx noise energy per sample eta, FP32, in the units of the NMSE norms.")])
reg(C,0x54,"CH_PEAK_BANK0","Verified peak of bank 0.",[
 (31,0,"PEAK","RO","0","Verified peak power of bank 0, unsigned integer (full scale is 2^30).")])
reg(C,0x58,"CH_PEAK_BANK1","Verified peak of bank 1.",[
 (31,0,"PEAK","RO","0","Verified peak power of bank 1, as CH_PEAK_BANK0.")])
reg(C,0x80,"CH_BRANCH_CFG","Branch k at 0x80 + 4k, k below BRANCHES.",[
 (3,0,"DELAY","RW","0","Delay m_k in samples. Branch k is at offset 0x80 + 4k."),
 (11,8,"LAG","RW","0","Lag g_k in samples. Refused when m_k + g_k > 15.")])
reg(C,0xC0,"CH_COEFF_MAP","Coefficients 4w to 4w+3 at 0xC0 + 4w, w from 0 to 7. Entry 4w+j is byte j.",[
 (3,0,"BRANCH","RW","0","Branch the coefficient feeds. Bits 7 to 0 hold coefficient 4w of word w at offset 0xC0 + 4w, bytes 1 to 3 coefficients 4w + 1 to 4w + 3 in the same layout."),
 (6,4,"POWER","RW","0","Power p of the basis term ``|x|^(2p)``."),
 (7,7,"ENABLE","RW","0","Coefficient used.")])
