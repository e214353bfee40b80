Q_W = 9
MSG_W = 6
POST_W = 8
POST_MAX = 127
LOW_W = MSG_W - 1
HIGH_W = POST_W - LOW_W
STEP_MAX = (1 << (HIGH_W - 1)) - 1
STEP_MIN = -(1 << (HIGH_W - 1))


def signed_range(width):
    return range(-(1 << (width - 1)), 1 << (width - 1))


def sat8(value):
    return max(-POST_MAX, min(POST_MAX, value))


def to_signed(bits, width):
    return bits - (1 << width) if bits >> (width - 1) else bits


# SC: low bits and, per carry of -1, 0 and +1, the stepped high part and its flags
def split(q):
    low = q & ((1 << LOW_W) - 1)
    high = q >> LOW_W
    steps = []
    for carry in (-1, 0, 1):
        stepped = high + carry
        steps.append((stepped & ((1 << HIGH_W) - 1), stepped > STEP_MAX, stepped < STEP_MIN,
                      stepped == STEP_MIN))
    return low, steps


# WB: six-bit add of the low bits and R_new, select by its two top bits
def split_sum(low, steps, r_new):
    low_sum = (low + (r_new & ((1 << (MSG_W + 1)) - 1))) & ((1 << (LOW_W + 2)) - 1)
    low_new = low_sum & ((1 << LOW_W) - 1)
    if low_sum >> (LOW_W + 1):
        pick = 0
    elif (low_sum >> LOW_W) & 1:
        pick = 2
    else:
        pick = 1
    high, top, bottom, on_edge = steps[pick]
    if top:
        return POST_MAX
    if bottom or (on_edge and low_new == 0):
        return -POST_MAX
    return to_signed((high << LOW_W) | low_new, POST_W)


# Every value of the nine-bit Q register, so also every Q that RD can form, with every R_new.
def test_split_sum_matches_sat8():
    for q in signed_range(Q_W):
        low, steps = split(q)
        for r_new in signed_range(MSG_W):
            assert split_sum(low, steps, r_new) == sat8(q + r_new), (q, r_new)


def test_carry_is_one_step():
    for low in range(1 << LOW_W):
        for r_new in signed_range(MSG_W):
            assert -1 <= (low + r_new) >> LOW_W <= 1
