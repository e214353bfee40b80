import math
import random

BIG_LANES = 64
BIG_CPW = 16
SMALL_LANES = 16
SMALL_CPW = 4
MAX_WEIGHT = 16

LEFT, RIGHT, MEASURE = 0, 1, 2


class Packing:
    """Variable renumbering and row lists shared by the 64-lane and 16-lane tables.

    Every 64-lane row is split into 16-lane rows, and the 16-lane table lists
    them row after row. Both tables therefore update the checks in the same
    order up to checks of one row, which are variable-disjoint, so one set of
    job files and reference results serves both.
    """

    def __init__(self, hw_index, big_rows, num_vars):
        self.hw_index = hw_index
        self.big_rows = big_rows
        self.num_vars = num_vars

    def rows(self, lanes):
        if lanes == BIG_LANES:
            return [[c for sub in row for c in sub] for row in self.big_rows]
        if lanes == SMALL_LANES:
            return [sub for row in self.big_rows for sub in row]
        raise ValueError(lanes)


def two_adic(value):
    power = 1
    while value % (2 * power) == 0:
        power *= 2
    return power


class GroupWindow:
    """Window of a two-block group code, cut into cosets of the Sylow 2-subgroup K.

    Checks and qubits are indexed by G = Z_l x Z_m, and check g of round t
    touches left qubits g - a and right qubits g - b for fixed offset sets.
    G is the direct product of K and an odd part Q, so g splits into a
    position in K and a coset in Q. The checks of one coset (a row coset)
    touch whole cosets of the columns (blocks). A block has one colour, and
    its variable at position p goes to bank colour + (64 / len(K)) * code(p),
    so a row whose blocks have distinct colours has no 64-lane bank conflict.
    """

    def __init__(self, window):
        code = window.code
        l, m = code.group_shape
        size = l * m
        if code.hz.shape != (size, 2 * size):
            raise ValueError(f"{code.name} is not a two-block group code")
        self.window = window
        self.shape = (l, m)
        self.k_shape = (two_adic(l), two_adic(m))
        self.k_size = self.k_shape[0] * self.k_shape[1]
        self.q_shape = (l // self.k_shape[0], m // self.k_shape[1])
        self.checks_per_round = size
        self.left_offsets = self.offsets(code.hz[0, :size])
        self.right_offsets = self.offsets(code.hz[0, size:])
        if BIG_LANES % self.k_size or self.k_size < 2:
            raise ValueError(f"{code.name}: Sylow 2-subgroup of order {self.k_size}")
        for offsets in (self.left_offsets, self.right_offsets):
            if len({self.coset(s) for s in offsets}) != len(offsets):
                raise ValueError(f"{code.name}: checks of one coset would share a qubit")

        self.element_of = {}
        for g1 in range(l):
            for g2 in range(m):
                self.element_of[(self.position((g1, g2)), self.coset((g1, g2)))] = (g1, g2)

        self.blocks = {}
        self.check_vars = []
        for t in range(window.rounds):
            for g1 in range(l):
                for g2 in range(m):
                    self.check_vars.append(self.touched(t, (g1, g2)))
        for c, touched in enumerate(self.check_vars):
            if sorted(v for v, _, _ in touched) != window.checks[c]:
                raise ValueError(f"{code.name}: check {c} is not a translate of check 0")

        self.cosets = [(t, (q1, q2)) for t in range(window.rounds)
                       for q1 in range(self.q_shape[0]) for q2 in range(self.q_shape[1])]
        self.coset_checks = {}
        self.coset_blocks = {}
        for t, q in self.cosets:
            members = []
            for a in range(self.k_shape[0]):
                for b in range(self.k_shape[1]):
                    g = self.element_of[((a, b), q)]
                    members.append(t * size + g[0] * m + g[1])
            self.coset_checks[(t, q)] = members
            self.coset_blocks[(t, q)] = {block for c in members for _, block, _ in self.check_vars[c]}

    def offsets(self, row):
        l, m = self.shape
        found = []
        for column in row.nonzero()[0]:
            h1, h2 = divmod(int(column), m)
            found.append(((-h1) % l, (-h2) % m))
        return found

    def position(self, g):
        return (g[0] % self.k_shape[0], g[1] % self.k_shape[1])

    def coset(self, g):
        return (g[0] % self.q_shape[0], g[1] % self.q_shape[1])

    def block(self, t, kind, g):
        key = (t, kind, self.coset(g))
        if key not in self.blocks:
            self.blocks[key] = len(self.blocks)
        return self.blocks[key]

    def touched(self, t, g):
        l, m = self.shape
        size = l * m
        base = t * self.window.block
        found = []
        for kind, offsets in ((LEFT, self.left_offsets), (RIGHT, self.right_offsets)):
            for s in offsets:
                h = ((g[0] - s[0]) % l, (g[1] - s[1]) % m)
                found.append((base + kind * size + h[0] * m + h[1], self.block(t, kind, h), self.position(h)))
        found.append((base + 2 * size + g[0] * m + g[1], self.block(t, MEASURE, g), self.position(g)))
        if t > 0:
            found.append((base - size + g[0] * m + g[1], self.block(t - 1, MEASURE, g), self.position(g)))
        return found

    def disjoint(self, first, second):
        blocks = set()
        for coset in first:
            blocks |= self.coset_blocks[coset]
        return not any(self.coset_blocks[coset] & blocks for coset in second)

    def weight(self, coset):
        return sum(len(self.check_vars[c]) for c in self.coset_checks[coset])


def hamiltonian_cycle(count, adjacent, rng, budget):
    """Depth-first search for a cycle through all rows, fewest onward choices first."""
    if count == 1:
        return [0]
    neighbours = [[j for j in range(count) if j != i and adjacent[i][j]] for i in range(count)]
    path = [0]
    used = [False] * count
    used[0] = True
    steps = [0]

    def extend():
        steps[0] += 1
        if steps[0] > budget:
            return False
        last = path[-1]
        if len(path) == count:
            return adjacent[last][0]
        choices = [j for j in neighbours[last] if not used[j]]
        rng.shuffle(choices)
        choices.sort(key=lambda j: sum(not used[k] for k in neighbours[j]))
        for j in choices:
            used[j] = True
            path.append(j)
            if extend():
                return True
            path.pop()
            used[j] = False
        return False

    return list(path) if extend() else None


def greedy_order(count, adjacent):
    order = [0]
    left = set(range(1, count))
    while left:
        follow = [j for j in sorted(left) if adjacent[order[-1]][j]]
        pick = follow[0] if follow else min(left)
        order.append(pick)
        left.discard(pick)
    return order


def cosets_per_row(group):
    widest = max(group.weight(coset) for coset in group.cosets)
    return max(1, min(BIG_LANES // widest, BIG_CPW // group.k_size))


def arrange(group, rng, per_row, attempts=200, budget=20000):
    """Group row cosets into 64-lane rows and order them so neighbours, wrap included, are disjoint."""
    best = None
    for _ in range(attempts):
        pool = list(group.cosets)
        rng.shuffle(pool)
        rows = []
        while pool:
            row = [pool.pop()]
            for coset in list(pool):
                if len(row) == per_row:
                    break
                if group.disjoint(row, [coset]):
                    row.append(coset)
                    pool.remove(coset)
            rows.append(row)
        if len(rows) > math.ceil(len(group.cosets) / per_row):
            continue
        adjacent = [[group.disjoint(a, b) for b in rows] for a in rows]
        cycle = hamiltonian_cycle(len(rows), adjacent, rng, budget)
        if cycle is not None:
            return [rows[i] for i in cycle]
        order = greedy_order(len(rows), adjacent)
        stalls = sum(not adjacent[order[i]][order[(i + 1) % len(order)]] for i in range(len(order)))
        if best is None or stalls < best[0]:
            best = (stalls, [rows[i] for i in order])
    if best is None:
        raise RuntimeError("no grouping of row cosets at the minimum row count")
    return best[1]


def colour_blocks(num_blocks, colours, capacity, row_blocks, rng, iterations=50000):
    """Tabu search for block colours with no repeat inside a row and at most capacity blocks a colour."""
    neighbours = [set() for _ in range(num_blocks)]
    for blocks in row_blocks:
        for b in blocks:
            neighbours[b] |= set(blocks) - {b}
    neighbours = [sorted(n) for n in neighbours]
    slots = [c for c in range(colours) for _ in range(capacity)]
    rng.shuffle(slots)
    colour = slots[:num_blocks]
    used = [colour.count(c) for c in range(colours)]
    clash = [[0] * colours for _ in range(num_blocks)]
    for b in range(num_blocks):
        for x in neighbours[b]:
            clash[b][colour[x]] += 1
    conflicts = sum(clash[b][colour[b]] for b in range(num_blocks)) // 2
    tabu = {}

    for step in range(iterations):
        if conflicts == 0:
            return colour
        best = None
        for b in range(num_blocks):
            own = clash[b][colour[b]]
            if not own:
                continue
            for c in range(colours):
                if c == colour[b] or used[c] >= capacity:
                    continue
                delta = clash[b][c] - own
                if tabu.get((b, c), -1) >= step and conflicts + delta > 0:
                    continue
                key = (delta, rng.random())
                if best is None or key < best[0]:
                    best = (key, b, c)
        if best is None:
            continue
        (delta, _), b, c = best
        old = colour[b]
        tabu[(b, old)] = step + 7 + rng.randrange(10) + conflicts // 2
        colour[b] = c
        used[old] -= 1
        used[c] += 1
        for x in neighbours[b]:
            clash[x][old] -= 1
            clash[x][c] += 1
        conflicts += delta
    return colour if conflicts == 0 else None


def hardware_index(group, colour, capacity):
    """Bank of a variable is colour + colours * (its position in K), then rows of 64 upwards."""
    colours = BIG_LANES // group.k_size
    k2 = group.k_shape[1]
    by_bank = {}
    for touched in group.check_vars:
        for v, block, p in touched:
            by_bank.setdefault(colour[block] + colours * (p[0] * k2 + p[1]), set()).add(v)
    hw = [None] * group.window.num_vars
    for bank, variables in by_bank.items():
        if len(variables) > capacity:
            raise RuntimeError(f"bank {bank} holds {len(variables)} variables")
        for j, v in enumerate(sorted(variables)):
            hw[v] = bank + BIG_LANES * j
    return hw


def sub_rows(group, row):
    """Pairs of checks whose 16-lane banks differ by construction.

    With 16 colours (K of order 4) the 16-lane bank is the colour, so a check
    of one coset pairs with a check of the other. With 8 colours (K of order
    8) the 16-lane bank is the colour and the parity of the second position
    coordinate, so checks one step apart in that coordinate pair up.
    """
    k1, k2 = group.k_shape
    if len(row) == 2 and group.k_size == 4:
        return [list(pair) for pair in zip(group.coset_checks[row[0]], group.coset_checks[row[1]])]
    if len(row) == 1 and group.k_size == 8 and k2 == 2:
        checks = group.coset_checks[row[0]]
        return [[checks[a * k2], checks[a * k2 + 1]] for a in range(k1)]
    return [[c] for coset in row for c in group.coset_checks[coset]]


class BuildPacking:
    """Variable numbering and rows of one lane count, for a window packed for each build apart."""

    def __init__(self, hw_index, row_list, num_vars, lanes):
        self.hw_index = hw_index
        self.row_list = row_list
        self.num_vars = num_vars
        self.lanes = lanes

    def rows(self, lanes):
        if lanes != self.lanes:
            raise ValueError(f"packed for {self.lanes} lanes, not {lanes}")
        return self.row_list


class RowAnnealer:
    """Simulated annealing over check places and variable banks at once.

    Each of the rows has a fixed number of places for checks. The cost
    counts repeated banks in every row and adds, for every two rows that
    follow each other in the cyclic order, the product of their counts of
    each variable. A table is valid once no row repeats a bank, and every
    pair of neighbours that still shares a variable costs a stall.
    """

    def __init__(self, checks, num_vars, rows, places, lanes, capacity, rng, conflict=3):
        self.conflict = conflict
        self.checks = checks
        self.num_vars = num_vars
        self.rows = rows
        self.places = places
        self.lanes = lanes
        self.capacity = capacity
        self.rng = rng
        spots = list(range(rows * places))
        if len(spots) < len(checks):
            raise ValueError(f"{len(checks)} checks do not fit {rows} rows")
        rng.shuffle(spots)
        self.place = spots[:len(checks)]
        self.check_at = [-1] * len(spots)
        for c, place in enumerate(self.place):
            self.check_at[place] = c
        banks = [b for b in range(lanes) for _ in range(capacity)]
        if len(banks) < num_vars:
            raise ValueError(f"{num_vars} variables do not fit {capacity} a bank")
        rng.shuffle(banks)
        self.bank = banks[:num_vars]
        self.used = [self.bank.count(b) for b in range(lanes)]
        self.var_checks = [[] for _ in range(num_vars)]
        for c, cols in enumerate(checks):
            for v in cols:
                self.var_checks[v].append(c)
        self.row_banks = [[0] * lanes for _ in range(rows)]
        self.row_vars = [[0] * num_vars for _ in range(rows)]
        self.cost = sum(self.enter(c, place) for c, place in enumerate(self.place))

    def enter(self, c, place):
        row = place // self.places
        banks, own = self.row_banks[row], self.row_vars[row]
        after, before = self.row_vars[(row + 1) % self.rows], self.row_vars[row - 1]
        added = 0
        for v in self.checks[c]:
            b = self.bank[v]
            added += self.conflict * (banks[b] > 0) + after[v] + before[v]
            banks[b] += 1
            own[v] += 1
        return added

    def leave(self, c, place):
        row = place // self.places
        banks, own = self.row_banks[row], self.row_vars[row]
        after, before = self.row_vars[(row + 1) % self.rows], self.row_vars[row - 1]
        removed = 0
        for v in self.checks[c]:
            b = self.bank[v]
            banks[b] -= 1
            own[v] -= 1
            removed += self.conflict * (banks[b] > 0) + after[v] + before[v]
        return -removed

    def set_bank(self, v, new):
        old = self.bank[v]
        change = 0
        for c in self.var_checks[v]:
            banks = self.row_banks[self.place[c] // self.places]
            banks[old] -= 1
            change += self.conflict * ((banks[new] > 0) - (banks[old] > 0))
            banks[new] += 1
        self.used[old] -= 1
        self.used[new] += 1
        self.bank[v] = new
        return change

    def swap_places(self, c, place):
        old, other = self.place[c], self.check_at[place]
        change = self.leave(c, old)
        if other >= 0:
            change += self.leave(other, place)
        change += self.enter(c, place)
        if other >= 0:
            change += self.enter(other, old)
        self.place[c], self.check_at[place], self.check_at[old] = place, c, other
        if other >= 0:
            self.place[other] = old
        return change

    def shared(self, first, second):
        return sum(a * b for a, b in zip(self.row_vars[first % self.rows], self.row_vars[second % self.rows]))

    def swap_rows(self, first, second):
        pairs = {tuple(sorted(((r + d) % self.rows, (r + d + 1) % self.rows)))
                 for r in (first, second) for d in (-1, 0)}
        before = sum(self.shared(a, b) for a, b in pairs)
        for table in (self.row_banks, self.row_vars):
            table[first], table[second] = table[second], table[first]
        a, b, size = first * self.places, second * self.places, self.places
        self.check_at[a:a + size], self.check_at[b:b + size] = self.check_at[b:b + size], self.check_at[a:a + size]
        for start in (a, b):
            for place in range(start, start + size):
                if self.check_at[place] >= 0:
                    self.place[self.check_at[place]] = place
        return sum(self.shared(a, b) for a, b in pairs) - before

    def free_bank(self, v):
        """A bank free in every row of a variable that repeats its bank somewhere, or None."""
        old = self.bank[v]
        homes = [self.row_banks[self.place[c] // self.places] for c in self.var_checks[v]]
        if not any(banks[old] > 1 for banks in homes):
            return None
        free = [b for b in range(self.lanes) if b != old and all(banks[b] == 0 for banks in homes)]
        return self.rng.choice(free) if free else self.rng.randrange(self.lanes)

    def run(self, steps, hot=1.0, cold=0.02):
        rng = self.rng
        for step in range(steps):
            if self.cost == 0:
                return
            temperature = hot * (cold / hot) ** (step / steps)
            pick = rng.random()
            if pick < 0.3:
                v, new = rng.randrange(self.num_vars), rng.randrange(self.lanes)
                old = self.bank[v]
                if new == old or self.used[new] >= self.capacity:
                    continue
                change = self.set_bank(v, new)
                undo = lambda: self.set_bank(v, old)
            elif pick < 0.45:
                v = rng.randrange(self.num_vars)
                old = self.bank[v]
                new = self.free_bank(v)
                if new is None:
                    continue
                if self.used[new] < self.capacity:
                    change = self.set_bank(v, new)
                    undo = lambda: self.set_bank(v, old)
                else:
                    u = rng.choice([x for x in range(self.num_vars) if self.bank[x] == new])
                    change = self.set_bank(v, new) + self.set_bank(u, old)
                    undo = lambda: self.set_bank(u, new) + self.set_bank(v, old)
            elif pick < 0.5:
                first, second = rng.randrange(self.rows), rng.randrange(self.rows)
                if first == second:
                    continue
                change = self.swap_rows(first, second)
                undo = lambda: self.swap_rows(first, second)
            elif pick < 0.6:
                v, u = rng.randrange(self.num_vars), rng.randrange(self.num_vars)
                old, other = self.bank[v], self.bank[u]
                if old == other:
                    continue
                change = self.set_bank(v, other) + self.set_bank(u, old)
                undo = lambda: self.set_bank(u, other) + self.set_bank(v, old)
            else:
                c, place = rng.randrange(len(self.checks)), rng.randrange(len(self.check_at))
                old = self.place[c]
                if place == old:
                    continue
                change = self.swap_places(c, place)
                undo = lambda: self.swap_places(c, old)
            if change <= 0 or rng.random() < math.exp(-change / temperature):
                self.cost += change
            else:
                undo()

    def row_list(self):
        rows = []
        for row in range(self.rows):
            members = [c for c in self.check_at[row * self.places:(row + 1) * self.places] if c >= 0]
            if members:
                rows.append(sorted(members))
        return rows


def table_cycles(row_list, checks, bank, lanes):
    """Cycles per sweep of rows recounted from scratch, or None where a row repeats a bank or overflows."""
    row_vars = []
    for row in row_list:
        slots = [v for c in row for v in checks[c]]
        if len(slots) > lanes or len({bank[v] for v in slots}) != len(slots):
            return None
        row_vars.append(set(slots))
    return len(row_vars) + dependent_pairs(row_vars) + 1


def anneal_build(window, lanes, seed, tries=4, steps=3000000):
    """Fewest cycles per sweep that annealing reaches for one lane count, trying row counts upwards."""
    cpw = BIG_CPW if lanes == BIG_LANES else SMALL_CPW
    places = min(cpw, lanes // max(len(c) for c in window.checks))
    capacity = math.ceil(window.num_vars / lanes)
    least = max(math.ceil(len(window.checks) / places), math.ceil(sum(len(c) for c in window.checks) / lanes))
    span = max(1, least // 12)
    rng = random.Random(seed)
    best = None
    for rows in range(least, least + tries * span, span):
        if best is not None and rows + 1 >= best[0]:
            break
        annealer = RowAnnealer(window.checks, window.num_vars, rows, places, lanes, capacity, rng)
        annealer.run(steps)
        row_list = annealer.row_list()
        cycles = table_cycles(row_list, window.checks, annealer.bank, lanes)
        if cycles is not None and (best is None or cycles < best[0]):
            best = (cycles, row_list, list(annealer.bank))
    if best is None:
        return None
    _, row_list, bank = best
    hw = [None] * window.num_vars
    for b in range(lanes):
        for j, v in enumerate(v for v in range(window.num_vars) if bank[v] == b):
            hw[v] = b + lanes * j
    return BuildPacking(hw, row_list, lanes * capacity, lanes)


def pack(window, seed, tries=4):
    """Rows of K cosets in a stall-free cyclic order, then block colours that fit both lane counts.

    The renumbered index space is padded to whole rows of 64 banks, so N can
    exceed the window's own variable count. Variables above the window's
    count appear in no slot and keep their prior. Returns the packing and
    the number of cosets in a row.
    """
    if max(len(c) for c in window.checks) > MAX_WEIGHT:
        raise ValueError("check weight above 16")
    group = GroupWindow(window)
    if group.k_size not in (4, 8):
        raise ValueError(f"no 16-lane pairing for K of order {group.k_size}")
    colours = BIG_LANES // group.k_size
    rng = random.Random(seed)
    least = math.ceil(len(group.blocks) / colours)
    for per_row in range(cosets_per_row(group), 0, -1):
        for capacity in (least, least + 1):
            for _ in range(tries):
                rows = arrange(group, rng, per_row)
                row_blocks = [sorted({b for coset in row for b in group.coset_blocks[coset]}) for row in rows]
                colour = colour_blocks(len(group.blocks), colours, capacity, row_blocks, rng)
                if colour is not None:
                    hw = hardware_index(group, colour, capacity)
                    return Packing(hw, [sub_rows(group, row) for row in rows], BIG_LANES * capacity), per_row
    raise RuntimeError("no block colouring without a 64-lane bank conflict")


def pack_builds(window, seed):
    """One packing for both lane counts, or one for each where the widest rows of cosets find no colouring.

    In that case each build's rows and banks are annealed apart, and the
    shared packing of narrower cosets stays only for a build where it takes
    fewer cycles.
    """
    shared, per_row = pack(window, seed)
    order_subrows(shared, window.checks)
    packings = {BIG_LANES: shared, SMALL_LANES: shared}
    if per_row == cosets_per_row(GroupWindow(window)):
        return packings
    for lanes in (BIG_LANES, SMALL_LANES):
        annealed = anneal_build(window, lanes, seed)
        if annealed is None:
            continue
        mine = [[annealed.hw_index[v] for c in row for v in window.checks[c]] for row in annealed.rows(lanes)]
        theirs = [[shared.hw_index[v] for c in row for v in window.checks[c]] for row in shared.rows(lanes)]
        if sweep_cycles(mine) < sweep_cycles(theirs):
            packings[lanes] = annealed
    return packings


def order_subrows(packing, checks):
    """Put first the sub-row that shares least with the previous row's last one."""
    rows = packing.big_rows
    for r in range(len(rows)):
        previous = set()
        if r > 0:
            previous = {v for c in rows[r - 1][-1] for v in checks[c]}
        rows[r].sort(key=lambda sub: len(previous & {v for c in sub for v in checks[c]}))


def layer_ends(rows, var_lists):
    """Close a layer where the next row would repeat one of its variables."""
    ends = [0] * len(rows)
    seen = set()
    for r in range(len(rows)):
        variables = set(var_lists[r])
        if seen & variables:
            ends[r - 1] = 1
            seen = set()
        seen |= variables
    ends[-1] = 1
    return ends


def dependent_pairs(var_lists):
    """Adjacent rows sharing a variable, counting the wrap from the last row to the first."""
    count = 0
    for r in range(len(var_lists)):
        if set(var_lists[r]) & set(var_lists[(r + 1) % len(var_lists)]):
            count += 1
    return count


def sweep_cycles(var_lists):
    return len(var_lists) + dependent_pairs(var_lists) + 1


def sweep_utilization(edges, lanes, rows, pairs):
    """Lane utilization per iteration: one cycle per row, per stall and per sweep boundary."""
    return edges / (lanes * (rows + pairs + 1))


def minimum_rows(weights, lanes, cpw):
    """Lower bound on W from the slot count and from the most checks that fit one row."""
    most, used = 0, 0
    for weight in sorted(weights):
        if most == cpw or used + weight > lanes:
            break
        most += 1
        used += weight
    return max(math.ceil(sum(weights) / lanes), math.ceil(len(weights) / most))
