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
        elif getattr(self.window, "edge_base", None) is not None:
            found.append((self.window.edge_base + g[0] * m + g[1], self.block(-1, MEASURE, g), self.position(g)))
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


class RowSearch:
    """Annealing of checks over a fixed number of rows in cyclic order.

    The cost counts every variable that a row holds twice, weighted so that
    a valid row outweighs a stall, and every variable that two neighbouring
    rows share. A row that holds no variable twice can take distinct banks,
    and a cost of zero is a table that never stalls.
    """

    REPEAT = 4

    def __init__(self, checks, rows, lanes, cpw, rng):
        self.checks = checks
        self.rows = rows
        self.lanes = lanes
        self.cpw = cpw
        self.rng = rng
        self.weight = [len(cols) for cols in checks]
        self.row_of = [None] * len(checks)
        self.slots = [0] * rows
        self.count = [0] * rows
        self.row_vars = [{} for _ in range(rows)]
        order = sorted(range(len(checks)), key=lambda c: (-self.weight[c], rng.random()))
        for c in order:
            fits = [r for r in range(rows) if self.fits(c, r)]
            if not fits:
                raise ValueError(f"{len(checks)} checks do not fill {rows} rows")
            self.add(c, max(fits, key=lambda r: (self.slots[r], rng.random())))
        self.cost = sum(self.placed_cost(c, self.row_of[c]) for c in range(len(checks))) // 2

    def fits(self, c, row):
        return self.slots[row] + self.weight[c] <= self.lanes and self.count[row] < self.cpw

    def placed_cost(self, c, row):
        """Cost between check c and the rest of its own row and of the rows beside it."""
        own = self.row_vars[row]
        after, before = self.row_vars[(row + 1) % self.rows], self.row_vars[row - 1]
        mine = 1 if self.row_of[c] == row else 0
        return sum(self.REPEAT * (own.get(v, 0) - mine) + after.get(v, 0) + before.get(v, 0)
                   for v in self.checks[c])

    def add(self, c, row):
        self.row_of[c] = row
        variables = self.row_vars[row]
        for v in self.checks[c]:
            variables[v] = variables.get(v, 0) + 1
        self.slots[row] += self.weight[c]
        self.count[row] += 1

    def remove(self, c):
        row = self.row_of[c]
        variables = self.row_vars[row]
        for v in self.checks[c]:
            if variables[v] == 1:
                del variables[v]
            else:
                variables[v] -= 1
        self.slots[row] -= self.weight[c]
        self.count[row] -= 1
        self.row_of[c] = None

    def move(self, c, row):
        change = -self.placed_cost(c, self.row_of[c])
        self.remove(c)
        change += self.placed_cost(c, row)
        self.add(c, row)
        return change

    def run(self, steps, hot=2.0, cold=0.05):
        rng = self.rng
        best = (self.cost, list(self.row_of))
        for step in range(steps):
            if self.cost == 0:
                break
            temperature = hot * (cold / hot) ** (step / steps)
            c = rng.randrange(len(self.checks))
            home = self.row_of[c]
            if rng.random() < 0.5:
                row = rng.randrange(self.rows)
                if row == home or not self.fits(c, row):
                    continue
                change = self.move(c, row)
                undo = [(c, home)]
            else:
                d = rng.randrange(len(self.checks))
                other = self.row_of[d]
                if other == home or self.slots[home] - self.weight[c] + self.weight[d] > self.lanes \
                        or self.slots[other] - self.weight[d] + self.weight[c] > self.lanes:
                    continue
                change = -self.placed_cost(d, other)
                self.remove(d)
                change += self.move(c, other) + self.placed_cost(d, home)
                self.add(d, home)
                undo = [(d, other), (c, home)]
            if change <= 0 or rng.random() < math.exp(-change / temperature):
                self.cost += change
                if self.cost < best[0]:
                    best = (self.cost, list(self.row_of))
            else:
                for check, _ in undo:
                    self.remove(check)
                for check, row in undo:
                    self.add(check, row)
        rows = [[] for _ in range(self.rows)]
        for c, row in enumerate(best[1]):
            rows[row].append(c)
        return [sorted(row) for row in rows if row]


def bank_colouring(row_list, checks, num_vars, lanes, capacity, rng, iterations):
    """Tabu search for banks that no row repeats, at most capacity variables a bank, or None."""
    neighbours = [set() for _ in range(num_vars)]
    for row in row_list:
        members = [v for c in row for v in checks[c]]
        for v in members:
            neighbours[v].update(members)
    neighbours = [sorted(n - {v}) for v, n in enumerate(neighbours)]

    # greedy start, most constrained first
    bank = [-1] * num_vars
    used = [0] * lanes
    for v in sorted(range(num_vars), key=lambda v: (-len(neighbours[v]), rng.random())):
        taken = {bank[u] for u in neighbours[v]}
        open_banks = [b for b in range(lanes) if used[b] < capacity]
        free = [b for b in open_banks if b not in taken] or open_banks
        bank[v] = min(free, key=lambda b: (used[b], rng.random()))
        used[bank[v]] += 1
    clash = [[0] * lanes for _ in range(num_vars)]
    for v in range(num_vars):
        for u in neighbours[v]:
            clash[v][bank[u]] += 1
    conflicts = sum(clash[v][bank[v]] for v in range(num_vars)) // 2

    def recolour(v, new):
        old = bank[v]
        bank[v] = new
        used[old] -= 1
        used[new] += 1
        for u in neighbours[v]:
            clash[u][old] -= 1
            clash[u][new] += 1

    tabu = {}
    for step in range(iterations):
        if conflicts == 0:
            return bank
        clashing = [v for v in range(num_vars) if clash[v][bank[v]]]
        members = [[] for _ in range(lanes)]
        for v in range(num_vars):
            members[bank[v]].append(v)
        best = None
        for v in clashing:
            own = clash[v][bank[v]]
            for b in range(lanes):
                if b == bank[v]:
                    continue
                delta = clash[v][b] - own
                if used[b] >= capacity:
                    # a full bank is entered by trading places with one of its variables
                    u = min(members[b], key=lambda u: clash[u][bank[v]] - clash[u][b])
                    delta += clash[u][bank[v]] - clash[u][b] - 2 * (u in neighbours[v])
                else:
                    u = None
                if tabu.get((v, b), -1) >= step and conflicts + delta > 0:
                    continue
                key = (delta, rng.random())
                if best is None or key < best[0]:
                    best = (key, v, b, u)
        if best is None:
            continue
        _, v, b, u = best
        old = bank[v]
        tabu[(v, old)] = step + len(clashing) // 2 + rng.randrange(10)
        if u is not None:
            tabu[(u, b)] = tabu[(v, old)]
            recolour(u, old)
        recolour(v, b)
        conflicts = sum(clash[x][bank[x]] for x in range(num_vars)) // 2
    return bank if conflicts == 0 else None


def search_build(window, lanes, seed, restarts=4, steps=400000, iterations=30000):
    """Rows and banks of one lane count, searched apart: rows by annealing, then banks by tabu search.

    Row counts are tried upwards from the lower bound, each with random
    restarts, and the search ends once no larger row count can take fewer
    cycles. Returns None where no restart finds rows and banks.
    """
    cpw = BIG_CPW if lanes == BIG_LANES else SMALL_CPW
    least_capacity = math.ceil(window.num_vars / lanes)
    least = minimum_rows([len(c) for c in window.checks], lanes, cpw)
    rng = random.Random(seed)
    best = None
    rows = least
    while best is None or rows + 1 < best[0]:
        if rows > 2 * least:
            break
        for _ in range(restarts):
            try:
                search = RowSearch(window.checks, rows, lanes, cpw, rng)
            except ValueError:
                break
            row_list = search.run(steps)
            var_lists = [[v for c in row for v in window.checks[c]] for row in row_list]
            if any(len(set(members)) != len(members) for members in var_lists):
                continue
            cycles = sweep_cycles(var_lists)
            if best is not None and cycles >= best[0]:
                continue
            for capacity in (least_capacity, least_capacity + 2):
                bank = bank_colouring(row_list, window.checks, window.num_vars, lanes, capacity, rng, iterations)
                if bank is not None:
                    best = (cycles, row_list, bank, capacity)
                    break
            if best is not None and best[0] == rows + 1:
                break
        rows += 1
    if best is None:
        return None
    _, row_list, bank, capacity = best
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

    In that case each build's rows and banks are searched apart, and the
    shared packing of narrower cosets stays only for a build where it takes
    fewer cycles.
    """
    shared, per_row = pack(window, seed)
    order_subrows(shared, window.checks)
    packings = {BIG_LANES: shared, SMALL_LANES: shared}
    if per_row == cosets_per_row(GroupWindow(window)):
        return packings
    for lanes in (BIG_LANES, SMALL_LANES):
        own = search_build(window, lanes, seed)
        if own is None:
            continue
        mine = [[own.hw_index[v] for c in row for v in window.checks[c]] for row in own.rows(lanes)]
        theirs = [[shared.hw_index[v] for c in row for v in window.checks[c]] for row in shared.rows(lanes)]
        if sweep_cycles(mine) < sweep_cycles(theirs):
            packings[lanes] = own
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
