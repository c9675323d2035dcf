import math


def clamp(value, low, high):
    return max(low, min(high, value))


def magnitude(i, q):
    x = abs(i) << 3
    y = abs(q) << 3
    for k in range(13):
        if y >= 0:
            x, y = x + (y >> k), y - (x >> k)
        else:
            x, y = x - (y >> k), y + (x >> k)
    return min(65535, (x * 39797) >> 19)


def lut_value(nodes, mag):
    idx = mag >> 9
    frac = mag & 511
    if idx >= 63:
        return nodes[63]
    a = nodes[idx]
    b = nodes[idx + 1]
    return a + (((b - a) * frac) >> 9)


def rsq(j):
    value = 0
    while (value + 1) ** 2 * (j + 1) <= 1 << 40:
        value += 1
    return value


RSQ = {j: rsq(j) for j in range(64, 256)}


def limit_sample(yi, yq, lim, limg):
    power = yi * yi + yq * yq
    if power > lim * lim:
        shift = (32 - power.bit_length()) // 2
        j = (power << (2 * shift)) >> 24
        scale = ((lim * RSQ[j]) << shift) >> 16
        assert scale <= 65535
        zi = int(math.copysign((abs(yi) * scale) >> 16, yi)) if yi else 0
        zq = int(math.copysign((abs(yq) * scale) >> 16, yq)) if yq else 0
    else:
        zi, zq = yi, yq
    guard = zi * zi + zq * zq > limg * limg
    if guard:
        bound = (limg * 46340) >> 16
        zi = clamp(zi, -bound, bound)
        zq = clamp(zq, -bound, bound)
    return zi, zq, guard


def run(clocks, branches, lines, limiter_offset, guard_offset, latency=28):
    """Clock-by-clock actuator written straight from the arithmetic rules.

    lines is a list of dicts per clock with keys rst_n, valid, slot, pair
    ((i0, q0), (i1, q1)), arm, arm_sel, timeout, limit, delay, lag and an
    optional write (bank, branch, node, i, q). Returns the output pairs by
    output line (None where o_dac_valid is low) and the guard count."""
    luts = [[[(0, 0)] * 64 for _ in range(branches)] for _ in range(2)]
    history = []
    selection = 0
    armed = False
    target = 0
    waited = 0
    in_flight = []
    outputs = [None] * clocks
    guards = 0
    results = {}
    for t in range(clocks):
        line = lines[t]
        if not line["rst_n"]:
            selection = 0
            armed = False
            history = []
            in_flight = []
            continue

        strobe = line["valid"] and line["slot"]
        if armed:
            waited += 1
            if strobe or (line["timeout"] and waited > line["timeout"]):
                selection = target
                armed = False

        if line["valid"]:
            lanes = list(line["pair"])
        else:
            lanes = [(0, 0), (0, 0)]
        pre = []
        for lane in lanes:
            history.append((lane, magnitude(*lane)))
            if selection == 0:
                pre.append(lane)
                continue
            total_i = 0
            total_q = 0
            for k in range(branches):
                m = line["delay"][k]
                g = line["lag"][k]
                position = len(history) - 1
                xi, xq = history[position - m][0] if position - m >= 0 else (0, 0)
                mag = history[position - m - g][1] if position - m - g >= 0 else 0
                nodes = luts[selection - 1][k]
                li = lut_value([node[0] for node in nodes], mag)
                lq = lut_value([node[1] for node in nodes], mag)
                total_i += xi * li - xq * lq
                total_q += xi * lq + xq * li
            pre.append((clamp((total_i + 4096) >> 13, -32768, 32767),
                        clamp((total_q + 4096) >> 13, -32768, 32767)))
        in_flight.append((t, line["valid"], pre))

        if line.get("write"):
            bank, branch, node, value_i, value_q = line["write"]
            luts[bank][branch][node] = (value_i, value_q)

        if line["arm"]:
            armed = True
            target = line["arm_sel"]
            waited = 0

        # pairs whose output line is t + 1 leave the pipeline now
        while in_flight and in_flight[0][0] + latency <= t + 1:
            start, valid, pre_pair = in_flight.pop(0)
            if start + latency > clocks - 1:
                continue
            if valid:
                lim = lines[min(start + limiter_offset, clocks - 1)]["limit"]
                limg = lines[min(start + guard_offset, clocks - 1)]["limit"]
                pair = []
                fired = False
                for yi, yq in pre_pair:
                    zi, zq, guard = limit_sample(yi, yq, lim, limg)
                    fired |= guard
                    pair.append((zi, zq))
                guards += fired
                results[start + latency] = tuple(pair)
    for line_number, pair in results.items():
        outputs[line_number] = pair
    return outputs, guards
