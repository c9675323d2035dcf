import numpy as np

OUTPUT_FIELDS = ("dac_valid", "dac_pair", "ack", "timeout_hit", "armed", "drain", "live_sel",
                 "guard_hit", "tap_valid", "tap_slot", "tap_pair", "lut_rd_data")


def pack_pairs(pairs):
    """(N, 2, 2) lane/component integers to 64-bit pair words."""
    pairs = np.asarray(pairs, np.int64) & 0xFFFF
    lane0 = (pairs[:, 0, 0] << 16) | pairs[:, 0, 1]
    lane1 = (pairs[:, 1, 0] << 16) | pairs[:, 1, 1]
    return [(int(high) << 32) | int(low) for high, low in zip(lane1, lane0)]


def signed16(value):
    return ((np.asarray(value, np.int64) & 0xFFFF) ^ 0x8000) - 0x8000


def unpack_pairs(words):
    words = np.asarray(words, dtype=object)
    low = np.array([int(word) & 0xFFFFFFFF for word in words], np.int64)
    high = np.array([int(word) >> 32 for word in words], np.int64)
    pairs = np.zeros((len(words), 2, 2), np.int64)
    for lane, value in enumerate((low, high)):
        pairs[:, lane, 0] = signed16(value >> 16)
        pairs[:, lane, 1] = signed16(value)
    return pairs


def write_stimulus(path, stim):
    tx = pack_pairs(stim.pair)
    play = pack_pairs(stim.play_pair)
    digits = 2 * stim.branches
    cfg = np.zeros(stim.clocks, dtype=object)
    for k in range(stim.branches):
        cfg = cfg + ((stim.lag[:, k].astype(object) << 4 | stim.delay[:, k].astype(object)) << (8 * k))
    data = ((stim.wr_i & 0xFFFF) << 16) | (stim.wr_q & 0xFFFF)
    with open(path, "w") as handle:
        for t in range(stim.clocks):
            handle.write(
                f"{stim.rst_n[t]:x} {stim.valid[t]:x} {stim.slot[t]:x} {tx[t]:016x} "
                f"{stim.src_play[t]:x} {stim.play_valid[t]:x} {stim.play_first[t]:x} {play[t]:016x} "
                f"{stim.arm[t]:x} {stim.arm_sel[t]:x} {stim.timeout[t]:08x} {stim.limit[t]:04x} "
                f"{stim.wr_valid[t]:x} {stim.wr_bank[t]:x} {stim.wr_branch[t]:x} {stim.wr_node[t]:02x} "
                f"{data[t]:08x} {stim.rd_valid[t]:x} {stim.rd_bank[t]:x} {stim.rd_branch[t]:x} "
                f"{stim.rd_node[t]:02x} {int(cfg[t]):0{digits}x}\n")


def read_outputs(path, clocks):
    """Observed outputs by line. Any line that does not parse raises ValueError."""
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
            try:
                rows.append([int(field, 16) for field in fields])
            except ValueError as error:
                raise ValueError(f"{path}:{number + 1}: {error}") from None
    if ended != clocks or len(rows) != clocks:
        raise ValueError(f"{path}: {len(rows)} lines, end marker {ended}, expected {clocks}")
    columns = list(zip(*rows))
    out = {}
    for name, column in zip(OUTPUT_FIELDS, columns):
        if name in ("dac_pair", "tap_pair"):
            out[name] = unpack_pairs(column)
        elif name == "lut_rd_data":
            words = np.array(column, np.int64)
            out[name] = np.stack([signed16(words >> 16), signed16(words)], axis=1)
        else:
            out[name] = np.array(column, np.int64)
    return out
