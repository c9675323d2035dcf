import numpy as np

from actuator_check import Result, check
from actuator_io import pack_pairs, signed16, unpack_pairs
from actuator_scenarios import dpd_luts, gaussian, random_taps, to_pairs
from ozk_model.actuator import Stimulus
from ozk_model.constants import LUT_NODES, SEL_BANK0, SEL_BANK1, SEL_BYPASS

BRANCHES = 12

BANK_OP = {"none": 0, "claim": 1, "adopt": 2, "built": 3, "trial": 4, "commit": 5,
           "rollback": 6, "abort": 7, "release": 8, "stop": 9}
BANK_EMPTY, BANK_LOADED, BANK_COMMITTED = 0, 1, 2
OWNER_NONE, OWNER_APB, OWNER_JOB = 0, 1, 2
TRIAL_IDLE, TRIAL_ARMED, TRIAL_RUNNING, TRIAL_ROLLING = 0, 1, 2, 3
ERR_NONE, ERR_REFUSED_WRITE = 0, 2
ERR_NOT_BETTER = 12
PHASE_DECIDE = 13

# bank_status_t from the most significant field down, (name, width)
STATUS_FIELDS = (("live", 2), ("state1", 2), ("state0", 2), ("owner1", 2), ("owner0", 2),
                 ("trial", 2), ("theta_valid1", 1), ("theta_valid0", 1), ("shadow", 1),
                 ("shadow_open", 1), ("change_armed", 1), ("hold_valid", 1),
                 ("hold_enable", 1), ("dpd_enabled", 1), ("config_open", 1),
                 ("enable_refused", 1), ("store_err", 5))

OUTPUT_FIELDS = ("dac_valid", "dac_pair", "ack", "timeout_hit", "armed", "drain", "live_sel",
                 "guard_hit", "arm", "arm_sel", "lut_wr", "status", "log", "op_done", "op_ok",
                 "op_bank", "apb_taken", "discard_taken", "config_taken", "job_wr_taken",
                 "enable_taken", "withdraw", "arm_now")


class BankPlan:
    """Stimulus of the pair, with the expectations written next to the events."""

    def __init__(self, clocks, seed):
        self.clocks = clocks
        self.rng = np.random.default_rng(seed)
        self.stim = Stimulus(clocks=clocks, branches=BRANCHES)
        self.fields = {name: np.zeros(clocks, np.int64) for name in (
            "apb_wr", "apb_branch", "apb_node", "apb_data", "enable_wr", "enable_value",
            "discard", "config", "job_busy", "job_op", "job_wr", "job_branch", "job_node",
            "job_data")}
        self.expect_status = []
        self.expect_ops = []
        self.expect_taken = []
        self.expect_logs = []
        self.expect_arms = []
        self.expect_withdraws = []

    def set(self, name, line, value=1):
        self.fields[name][line] = value

    def strobe(self, line):
        self.stim.valid[line] = 1
        self.stim.slot[line] = 1

    def load(self, start, table, source):
        """A full table, one write request a clock, through APB or the job stream."""
        t = start
        for branch in range(BRANCHES):
            for node in range(LUT_NODES):
                self.set(f"{source}_wr", t)
                self.set(f"{source}_branch", t, branch)
                self.set(f"{source}_node", t, node)
                value = (int(table[branch, node, 0]) & 0xFFFF) << 16 | (int(table[branch, node, 1]) & 0xFFFF)
                self.set(f"{source}_data", t, value)
                t += 1
        return t

    def op(self, line, name, ok):
        self.set("job_op", line, BANK_OP[name])
        self.expect_ops.append((line, name, ok))

    def status(self, line, **values):
        self.expect_status.append((line, values))

    def taken(self, line, kind, accepted, value=1):
        self.set({"apb": "apb_wr", "discard": "discard", "config": "config",
                  "enable": "enable_wr"}[kind], line)
        if kind == "enable":
            self.set("enable_value", line, value)
        self.expect_taken.append((line, kind, accepted))

    def log(self, start, stop, code, phase=None):
        self.expect_logs.append((start, stop, code, phase))

    def arm(self, line, selection=None, within=6):
        """An arm of the given selection (any bank when None) within a few clocks of line."""
        self.expect_arms.append((line, line + within, selection))

    def withdraw(self, line, within=6):
        """A withdraw of the pending change within a few clocks of line."""
        self.expect_withdraws.append((line, line + within))


def scenario(seed=101):
    clocks = 9000
    plan = BankPlan(clocks, seed)
    stim = plan.stim
    rng = plan.rng
    pairs = to_pairs(gaussian(rng, 2 * clocks, -14.0))
    stim.pair[:] = pairs[:clocks]
    stim.valid[:] = 1
    stim.valid[:6] = 0
    stim.rst_n[:6] = 0
    delay, lag = random_taps(rng, BRANCHES)
    stim.delay[:] = delay
    stim.lag[:] = lag
    stim.limit[:] = 26000
    tables = [dpd_luts(rng, BRANCHES), dpd_luts(rng, BRANCHES, memory=0.15)]

    # after reset: bypass, both banks empty, shadow bank 0
    plan.status(10, live=SEL_BYPASS, state0=BANK_EMPTY, state1=BANK_EMPTY, trial=TRIAL_IDLE,
                shadow=0, owner0=OWNER_NONE, owner1=OWNER_NONE, store_err=ERR_NONE)
    plan.status(15, enable_refused=1)
    plan.taken(20, "enable", False)
    plan.status(40, live=SEL_BYPASS, change_armed=0)

    # APB load of bank 0, still not enabled because only loaded
    plan.taken(50, "apb", True)
    end = plan.load(51, tables[0], "apb")
    plan.status(end + 5, state0=BANK_LOADED, owner0=OWNER_APB, theta_valid0=0, state1=BANK_EMPTY)
    plan.status(end + 15, enable_refused=1)
    plan.taken(end + 20, "enable", False)
    plan.status(end + 40, live=SEL_BYPASS)

    # a job adopts the load and trials it
    t = end + 60
    plan.fields["job_busy"][t:t + 400] = 1
    plan.op(t + 5, "commit", False)
    plan.op(t + 10, "adopt", True)
    plan.status(t + 15, owner0=OWNER_JOB)
    plan.op(t + 20, "trial", True)
    plan.status(t + 25, trial=TRIAL_ARMED)
    plan.arm(t + 20, SEL_BANK0)
    plan.taken(t + 30, "apb", False)
    plan.status(t + 30, shadow_open=0)
    plan.op(t + 40, "commit", False)
    plan.strobe(t + 100)
    plan.status(t + 110, trial=TRIAL_RUNNING, shadow_open=0)
    plan.op(t + 150, "commit", True)
    plan.status(t + 160, trial=TRIAL_IDLE, state0=BANK_COMMITTED, owner0=OWNER_NONE,
                live=SEL_BANK0, shadow=1, enable_refused=0)
    plan.op(t + 170, "release", True)

    # shadow window: armed, draining, open
    t += 420
    plan.taken(t, "apb", True)
    end = plan.load(t + 1, tables[1], "apb")
    plan.status(end + 5, state1=BANK_LOADED, owner1=OWNER_APB, state0=BANK_COMMITTED)
    t = end + 20
    plan.taken(t, "enable", True, value=0)
    plan.arm(t, SEL_BYPASS)
    plan.status(t + 10, change_armed=1, shadow_open=0, store_err=ERR_REFUSED_WRITE)
    plan.taken(t + 50, "apb", False)
    plan.taken(t + 60, "discard", False)
    plan.taken(t + 70, "config", False)
    plan.strobe(t + 200)
    plan.taken(t + 210, "apb", False)
    plan.status(t + 210, live=SEL_BYPASS, shadow_open=0, store_err=ERR_REFUSED_WRITE)
    plan.taken(t + 260, "apb", True)
    plan.status(t + 262, shadow_open=1, store_err=ERR_NONE, config_open=1)

    # configuration write empties both banks, and an enable is refused after it
    plan.taken(t + 300, "config", True)
    plan.status(t + 310, state0=BANK_EMPTY, state1=BANK_EMPTY, owner0=OWNER_NONE,
                owner1=OWNER_NONE, theta_valid0=0, theta_valid1=0)
    plan.status(t + 315, enable_refused=1)
    plan.taken(t + 320, "enable", False)
    plan.status(t + 340, live=SEL_BYPASS, change_armed=0)

    # a job claims, fills, trials and is rolled back, then trials again and commits
    t += 400
    plan.fields["job_busy"][t:t + 1400] = 1
    plan.op(t, "claim", True)
    end = plan.load(t + 10, tables[0], "job")
    plan.op(end + 5, "built", True)
    plan.op(end + 10, "trial", True)
    plan.arm(end + 10)
    plan.strobe(end + 100)
    plan.status(end + 110, trial=TRIAL_RUNNING)
    plan.op(end + 120, "rollback", True)
    plan.arm(end + 120, SEL_BYPASS)
    plan.log(end + 120, end + 130, ERR_NOT_BETTER, PHASE_DECIDE)
    plan.status(end + 130, trial=TRIAL_ROLLING, shadow_open=0)
    plan.taken(end + 140, "apb", False)
    plan.strobe(end + 200)
    plan.status(end + 210, trial=TRIAL_IDLE, live=SEL_BYPASS)
    plan.op(end + 250, "trial", True)
    plan.arm(end + 250)
    plan.strobe(end + 300)
    plan.op(end + 350, "commit", True)
    plan.status(end + 360, trial=TRIAL_IDLE, dpd_enabled=1)
    plan.op(end + 370, "release", True)
    t = t + 1450

    # enable and disable, a repeated enable arms nothing, a held disable
    plan.taken(t, "enable", True, value=0)
    plan.arm(t, SEL_BYPASS)
    plan.strobe(t + 50)
    plan.status(t + 60, live=SEL_BYPASS, dpd_enabled=0)
    plan.taken(t + 100, "enable", True)
    plan.arm(t + 100)
    plan.strobe(t + 150)
    plan.status(t + 160, dpd_enabled=1, change_armed=0)
    plan.taken(t + 200, "enable", True)
    plan.status(t + 205, change_armed=0)
    plan.strobe(t + 250)
    plan.fields["job_busy"][t + 300:t + 400] = 1
    plan.taken(t + 320, "enable", True, value=0)
    plan.status(t + 330, hold_valid=1, hold_enable=0, dpd_enabled=0, change_armed=0)
    plan.strobe(t + 350)
    plan.arm(t + 400, SEL_BYPASS)
    plan.strobe(t + 450)
    plan.status(t + 460, hold_valid=0, live=SEL_BYPASS, dpd_enabled=0)

    # a trial withdrawn by abort before it flips, then an enable applied by the timeout
    t += 500
    plan.fields["job_busy"][t:t + 1000] = 1
    plan.op(t, "claim", True)
    end = plan.load(t + 10, tables[1], "job")
    plan.op(end + 10, "trial", True)
    plan.arm(end + 10)
    plan.op(end + 30, "abort", True)
    plan.arm(end + 30, SEL_BYPASS)
    plan.strobe(end + 100)
    plan.status(end + 110, trial=TRIAL_IDLE, live=SEL_BYPASS)
    plan.op(end + 120, "release", True)
    t = t + 1010

    # STOP withdraws an armed trial without a strobe, the candidate stays loaded
    plan.op(t, "claim", True)
    end = plan.load(t + 10, tables[0], "job")
    plan.fields["job_busy"][t:end + 530] = 1
    plan.op(end + 10, "trial", True)
    plan.arm(end + 10, SEL_BANK0)
    plan.status(end + 25, trial=TRIAL_ARMED, change_armed=1)
    plan.op(end + 30, "stop", True)
    plan.withdraw(end + 30)
    plan.status(end + 40, trial=TRIAL_IDLE, live=SEL_BYPASS, change_armed=0, shadow_open=1,
                state0=BANK_LOADED, owner0=OWNER_JOB, state1=BANK_COMMITTED)

    # STOP of a flipped trial arms the flip back to apply at once
    plan.op(end + 60, "trial", True)
    plan.arm(end + 60, SEL_BANK0)
    plan.strobe(end + 100)
    plan.status(end + 110, trial=TRIAL_RUNNING)
    plan.op(end + 150, "stop", True)
    plan.arm(end + 150, SEL_BYPASS)
    plan.status(end + 160, trial=TRIAL_IDLE, live=SEL_BYPASS, change_armed=0,
                state0=BANK_LOADED, owner0=OWNER_JOB)

    # STOP of a rollback that waits for a strobe withdraws it and arms it at once
    plan.op(end + 250, "trial", True)
    plan.arm(end + 250, SEL_BANK0)
    plan.strobe(end + 300)
    plan.status(end + 310, trial=TRIAL_RUNNING)
    plan.op(end + 350, "rollback", True)
    plan.arm(end + 350, SEL_BYPASS)
    plan.log(end + 350, end + 360, ERR_NOT_BETTER, PHASE_DECIDE)
    plan.status(end + 380, trial=TRIAL_ROLLING)
    plan.op(end + 400, "stop", True)
    plan.withdraw(end + 400)
    plan.arm(end + 400, SEL_BYPASS)
    plan.status(end + 420, trial=TRIAL_IDLE, live=SEL_BYPASS, change_armed=0,
                state0=BANK_LOADED, state1=BANK_COMMITTED)

    # STOP in the clock of the strobe that applies the candidate: the apply wins
    plan.op(end + 440, "trial", True)
    plan.arm(end + 440, SEL_BANK0)
    plan.op(end + 480, "stop", True)
    plan.strobe(end + 481)
    plan.withdraw(end + 480)
    plan.arm(end + 482, SEL_BYPASS)
    plan.status(end + 495, trial=TRIAL_IDLE, live=SEL_BYPASS, change_armed=0,
                state0=BANK_LOADED, state1=BANK_COMMITTED)
    plan.op(end + 510, "release", True)
    plan.status(end + 520, owner0=OWNER_NONE, state0=BANK_LOADED, enable_refused=0)
    t = end + 570

    stim.timeout[t:] = 60
    plan.taken(t + 10, "enable", True)
    plan.arm(t + 10)
    plan.status(t + 120, dpd_enabled=1, change_armed=0, shadow_open=1)
    return plan


def write(path, plan):
    stim = plan.stim
    f = plan.fields
    tx = pack_pairs(stim.pair)
    cfg = 0
    for k in range(BRANCHES):
        cfg |= (int(stim.lag[0, k]) << 4 | int(stim.delay[0, k])) << (8 * k)
    with open(path, "w") as handle:
        for t in range(plan.clocks):
            handle.write(
                f"{stim.rst_n[t]:x} {stim.valid[t]:x} {stim.slot[t]:x} {tx[t]:016x} "
                f"{stim.timeout[t]:08x} {stim.limit[t]:04x} {cfg:024x} "
                f"{f['apb_wr'][t]:x} {f['apb_branch'][t]:x} {f['apb_node'][t]:02x} "
                f"{f['apb_data'][t]:08x} {f['enable_wr'][t]:x} {f['enable_value'][t]:x} "
                f"{f['discard'][t]:x} {f['config'][t]:x} {f['job_busy'][t]:x} "
                f"{f['job_op'][t]:x} {f['job_wr'][t]:x} {f['job_branch'][t]:x} "
                f"{f['job_node'][t]:02x} {f['job_data'][t]:08x}\n")


def read(path, clocks):
    rows = []
    ended = None
    with open(path) as handle:
        for number, line in enumerate(handle):
            if line.startswith("#"):
                if line.startswith("# end"):
                    ended = int(line.split()[2])
                continue
            fields = line.split()
            if len(fields) != len(OUTPUT_FIELDS):
                raise ValueError(f"{path}:{number + 1}: {len(fields)} fields")
            rows.append([int(field, 16) for field in fields])
    if ended != clocks or len(rows) != clocks:
        raise ValueError(f"{path}: {len(rows)} lines, end marker {ended}, expected {clocks}")
    columns = dict(zip(OUTPUT_FIELDS, zip(*rows)))
    out = {}
    for name, column in columns.items():
        if name == "dac_pair":
            out[name] = unpack_pairs(column)
        else:
            out[name] = np.array(column, dtype=object if name in ("lut_wr",) else np.int64)
    return out


def decode_status(words):
    fields = {}
    shift = sum(width for _, width in STATUS_FIELDS)
    for name, width in STATUS_FIELDS:
        shift -= width
        fields[name] = (np.asarray(words, np.int64) >> shift) & ((1 << width) - 1)
    return fields


def actuator_stimulus(plan, seen):
    """The actuator's own inputs: traffic from the plan, arms and writes as taken at each edge."""
    stim = plan.stim
    clocks = plan.clocks
    words = seen["lut_wr"]
    for t in range(clocks - 1):
        stim.arm[t] = seen["arm"][t + 1]
        stim.arm_sel[t] = seen["arm_sel"][t + 1]
        stim.arm_now[t] = seen["arm_now"][t + 1]
        stim.withdraw[t] = seen["withdraw"][t + 1]
        word = int(words[t + 1])
        stim.wr_valid[t] = word >> 43 & 1
        stim.wr_bank[t] = word >> 42 & 1
        stim.wr_branch[t] = word >> 38 & 15
        stim.wr_node[t] = word >> 32 & 63
        stim.wr_i[t] = signed16(word >> 16)
        stim.wr_q[t] = signed16(word)
    return stim


def check_bank(plan, seen):
    result = Result("bank")
    status = decode_status(seen["status"])

    for line, values in plan.expect_status:
        for name, value in values.items():
            if status[name][line] != value:
                result.fail(f"line {line}: status {name} {status[name][line]}, expected {value}")

    for line, name, ok in plan.expect_ops:
        if seen["op_done"][line + 1] != 1 or seen["op_ok"][line + 1] != int(ok):
            result.fail(f"line {line}: {name} answered done {seen['op_done'][line + 1]} "
                        f"ok {seen['op_ok'][line + 1]}, expected ok {int(ok)}")

    for line, kind, accepted in plan.expect_taken:
        taken = seen[f"{kind}_taken"][line + 1]
        if taken != int(accepted):
            result.fail(f"line {line}: {kind} {'accepted' if taken else 'refused'}, expected "
                        f"{'accepted' if accepted else 'refused'} (store_err "
                        f"{status['store_err'][line]}, config_open {status['config_open'][line]})")

    logs = [(t, (int(word) >> 6) & 31, int(word) & 15) for t, word in enumerate(seen["log"])
            if int(word) >> 11 & 1]
    for start, stop, code, phase in plan.expect_logs:
        found = [entry for entry in logs if start <= entry[0] <= stop and entry[1] == code
                 and (phase is None or entry[2] == phase)]
        if not found:
            result.fail(f"no log entry with code {code} between lines {start} and {stop}")
    expected_codes = sorted(code for _, _, code, _ in plan.expect_logs)
    seen_codes = sorted(code for _, code, _ in logs)
    if seen_codes != expected_codes:
        result.fail(f"log codes {seen_codes}, expected {expected_codes}")

    # arms: exactly the expected ones, each in its window
    arms = np.nonzero(seen["arm"])[0] - 1
    matched = set()
    for start, stop, selection in plan.expect_arms:
        inside = [line for line in arms if start <= line <= stop]
        if len(inside) != 1:
            result.fail(f"{len(inside)} arms between lines {start} and {stop}, expected one")
            continue
        matched.add(inside[0])
        chosen = seen["arm_sel"][inside[0] + 1]
        if selection is None and chosen not in (SEL_BANK0, SEL_BANK1):
            result.fail(f"line {inside[0]}: armed selection {chosen}, expected a bank")
        elif selection is not None and chosen != selection:
            result.fail(f"line {inside[0]}: armed selection {chosen}, expected {selection}")
    unexpected = [line for line in arms if line not in matched]
    if unexpected:
        result.fail(f"{len(unexpected)} unexpected arms, first at line {unexpected[0]}")

    # withdraws: exactly the expected ones, and every arm during a stop applies at once
    withdraws = np.nonzero(seen["withdraw"])[0] - 1
    matched = set()
    for start, stop in plan.expect_withdraws:
        inside = [line for line in withdraws if start <= line <= stop]
        if len(inside) != 1:
            result.fail(f"{len(inside)} withdraws between lines {start} and {stop}, expected one")
            continue
        matched.add(inside[0])
    unexpected = [line for line in withdraws if line not in matched]
    if unexpected:
        result.fail(f"{len(unexpected)} unexpected withdraws, first at line {unexpected[0]}")

    # every job write request while the window is open reaches the shadow bank
    requested = int(np.count_nonzero(plan.fields["job_wr"]))
    taken = int(np.count_nonzero(seen["job_wr_taken"]))
    if taken != requested:
        result.fail(f"{taken} of {requested} job LUT writes passed the shadow window")

    # the actuator with the arms and writes the manager gave it
    stim = actuator_stimulus(plan, seen)
    actuator_seen = {name: seen[name] for name in ("dac_valid", "dac_pair", "ack", "timeout_hit",
                                                   "armed", "drain", "live_sel", "guard_hit")}
    checked = check("bank", stim, actuator_seen, check_tap=False, mixing=True)
    result.failures += checked.failures
    result.figures = checked.figures
    result.figures["status checks"] = sum(len(values) for _, values in plan.expect_status)
    result.figures["job ops"] = len(plan.expect_ops)
    result.figures["refusal checks"] = len(plan.expect_taken)
    result.figures["log entries"] = len(logs)
    result.figures["arms"] = len(arms)
    result.figures["withdraws"] = len(withdraws)
    return result
