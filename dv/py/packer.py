import math
import random

BIG_LANES = 64
BIG_CPW = 16
SMALL_LANES = 16
SMALL_CPW = 4
MAX_WEIGHT = 16
SUBS_PER_ROW = 8


class Packing:
    """Variable renumbering and row lists shared by the 64-lane and 16-lane tables.

    Every 64-lane row is split into 16-lane rows, and the 16-lane table lists
    them row after row. Both tables therefore update the checks in the same
    order up to checks of one row, which are variable-disjoint, so one set of
    job files and reference results serves both.
    """

    def __init__(self, hw_index, big_rows):
        self.hw_index = hw_index
        self.big_rows = big_rows

    def rows(self, lanes):
        if lanes == BIG_LANES:
            return [[c for sub in row for c in sub] for row in self.big_rows]
        if lanes == SMALL_LANES:
            return [sub for row in self.big_rows for sub in row]
        raise ValueError(lanes)


class IndexedSet:
    def __init__(self):
        self.items = []
        self.where = {}

    def add(self, item):
        if item not in self.where:
            self.where[item] = len(self.items)
            self.items.append(item)

    def discard(self, item):
        index = self.where.pop(item, None)
        if index is None:
            return
        last = self.items.pop()
        if index < len(self.items):
            self.items[index] = last
            self.where[last] = index


class Annealer:
    def __init__(self, checks, num_vars, num_rows, seed, adjacency_weight):
        self.checks = checks
        self.num_vars = num_vars
        self.num_rows = num_rows
        self.rng = random.Random(seed)
        self.adjacency_weight = adjacency_weight
        self.occurrences = [[] for _ in range(num_vars)]
        for c, cols in enumerate(checks):
            for v in cols:
                self.occurrences[v].append(c)

        self.hw = list(range(num_vars))
        self.rng.shuffle(self.hw)
        self.big_count = [[0] * BIG_LANES for _ in range(num_rows)]
        self.small_count = [[0] * SMALL_LANES for _ in range(num_rows * SUBS_PER_ROW)]
        self.present = [[0] * num_vars for _ in range(num_rows)]
        self.sub_edges = [0] * (num_rows * SUBS_PER_ROW)
        self.sub_checks = [0] * (num_rows * SUBS_PER_ROW)
        self.row_edges = [0] * num_rows
        self.row_checks = [0] * num_rows
        self.place = [None] * len(checks)
        self.members = [set() for _ in range(num_rows * SUBS_PER_ROW)]
        self.hot = IndexedSet()
        self.conflicts = 0
        self.adjacency = 0

        order = list(range(len(checks)))
        self.rng.shuffle(order)
        row, sub = 0, 0
        for c in order:
            while not self.fits(c, row, sub):
                sub += 1
                if sub == SUBS_PER_ROW:
                    row, sub = row + 1, 0
                if row == num_rows:
                    raise OverflowError("rows exhausted")
            self.add(c, row, sub)

    def fits(self, c, row, sub, leaving=None):
        slot = row * SUBS_PER_ROW + sub
        sub_edges, sub_checks = self.sub_edges[slot], self.sub_checks[slot]
        row_edges, row_checks = self.row_edges[row], self.row_checks[row]
        for other in (c, leaving):
            if other is None or self.place[other] is None:
                continue
            other_row, other_sub = self.place[other]
            weight = len(self.checks[other])
            if other_row == row:
                row_edges -= weight
                row_checks -= 1
                if other_sub == sub:
                    sub_edges -= weight
                    sub_checks -= 1
        weight = len(self.checks[c])
        return (sub_edges + weight <= SMALL_LANES and sub_checks < SMALL_CPW
                and row_edges + weight <= BIG_LANES and row_checks < BIG_CPW)

    def bump(self, key, table, index, step):
        before = table[index]
        table[index] = before + step
        if step > 0:
            if before == 1:
                self.hot.add((key, index))
            return 1 if before >= 1 else 0
        if before == 2:
            self.hot.discard((key, index))
        return -1 if before >= 2 else 0

    def touch(self, row, v, step):
        before = self.present[row][v]
        self.present[row][v] = before + step
        if (step > 0 and before == 0) or (step < 0 and before == 1):
            shared = (self.present[row - 1][v] > 0) + (self.present[(row + 1) % self.num_rows][v] > 0)
            return shared if step > 0 else -shared
        return 0

    def add(self, c, row, sub, step=1):
        slot = row * SUBS_PER_ROW + sub
        weight = len(self.checks[c])
        conflicts, shared = 0, 0
        for v in self.checks[c]:
            bank = self.hw[v]
            conflicts += self.bump(-1 - row, self.big_count[row], bank % BIG_LANES, step)
            conflicts += self.bump(slot, self.small_count[slot], bank % SMALL_LANES, step)
            shared += self.touch(row, v, step)
        self.sub_edges[slot] += step * weight
        self.sub_checks[slot] += step
        self.row_edges[row] += step * weight
        self.row_checks[row] += step
        if step > 0:
            self.place[c] = (row, sub)
            self.members[slot].add(c)
        else:
            self.place[c] = None
            self.members[slot].discard(c)
        self.conflicts += conflicts
        self.adjacency += shared
        return conflicts + self.adjacency_weight * shared

    def remove(self, c):
        row, sub = self.place[c]
        return self.add(c, row, sub, -1)

    def swap_vars(self, u, w):
        delta = 0
        for v, new in ((u, self.hw[w]), (w, self.hw[u])):
            old = self.hw[v]
            for c in self.occurrences[v]:
                row, sub = self.place[c]
                slot = row * SUBS_PER_ROW + sub
                delta += self.bump(-1 - row, self.big_count[row], old % BIG_LANES, -1)
                delta += self.bump(-1 - row, self.big_count[row], new % BIG_LANES, 1)
                delta += self.bump(slot, self.small_count[slot], old % SMALL_LANES, -1)
                delta += self.bump(slot, self.small_count[slot], new % SMALL_LANES, 1)
        self.hw[u], self.hw[w] = self.hw[w], self.hw[u]
        self.conflicts += delta
        return delta

    def pick_culprit(self):
        key, bank = self.rng.choice(self.hot.items)
        if key < 0:
            row = -1 - key
            slots = range(row * SUBS_PER_ROW, (row + 1) * SUBS_PER_ROW)
            lanes = BIG_LANES
        else:
            slots = [key]
            lanes = SMALL_LANES
        found = [(v, c) for slot in slots for c in self.members[slot]
                 for v in self.checks[c] if self.hw[v] % lanes == bank]
        return self.rng.choice(found)

    def run(self, iterations, start_temperature=0.6, end_temperature=0.1):
        rng = self.rng
        num_checks = len(self.checks)
        best = None
        ratio = end_temperature / start_temperature
        for step in range(iterations):
            temperature = start_temperature * ratio ** (step / iterations)
            choice = rng.random()
            culprit = self.pick_culprit() if self.hot.items and rng.random() < 0.8 else None
            if choice < 0.5:
                u = culprit[0] if culprit else rng.randrange(self.num_vars)
                w = rng.randrange(self.num_vars)
                if u == w:
                    continue
                delta = self.swap_vars(u, w)
                undo = (self.swap_vars, (u, w))
            elif choice < 0.8:
                c1 = culprit[1] if culprit else rng.randrange(num_checks)
                c2 = rng.randrange(num_checks)
                p1, p2 = self.place[c1], self.place[c2]
                if p1 == p2 or not self.fits(c1, *p2, leaving=c2) or not self.fits(c2, *p1, leaving=c1):
                    continue
                delta = self.remove(c1) + self.remove(c2) + self.add(c1, *p2) + self.add(c2, *p1)
                undo = (self.swap_checks_back, (c1, c2, p1, p2))
            else:
                c = culprit[1] if culprit else rng.randrange(num_checks)
                target = (rng.randrange(self.num_rows), rng.randrange(SUBS_PER_ROW))
                origin = self.place[c]
                if target == origin or not self.fits(c, *target):
                    continue
                delta = self.remove(c) + self.add(c, *target)
                undo = (self.move_back, (c, origin))
            if delta > 0 and rng.random() >= math.exp(-delta / temperature):
                undo[0](*undo[1])
                continue
            if self.conflicts == 0 and (best is None or self.adjacency < best[0]):
                best = (self.adjacency, list(self.hw), list(self.place))
                if self.adjacency == 0:
                    break
        return best

    def swap_checks_back(self, c1, c2, p1, p2):
        self.remove(c1)
        self.remove(c2)
        self.add(c1, *p1)
        self.add(c2, *p2)

    def move_back(self, c, origin):
        self.remove(c)
        self.add(c, *origin)


def pack(window, seed, iterations=100000, adjacency_weight=0.05, start_fill=0.8, max_extra_rows=24):
    """Find a renumbering and rows with no bank conflict at 64 and at 16 lanes.

    Simulated annealing over the hardware index of every variable and the
    place of every check (row and 16-lane sub-row), starting from the rows
    that hold the edges at a fill of start_fill and adding a row whenever a run ends with
    conflicts left. Moves mostly start from a variable in conflict. A small
    cost on variables shared by neighbouring rows, wrap included, orders the
    rows against hazard stalls.
    """
    checks, num_vars = window.checks, window.num_vars
    for c in checks:
        if len(c) > MAX_WEIGHT:
            raise ValueError("check weight above 16")
    edges = sum(len(c) for c in checks)
    first = math.ceil(edges / (BIG_LANES * start_fill))
    for num_rows in range(first, first + max_extra_rows + 1):
        try:
            annealer = Annealer(checks, num_vars, num_rows, seed + num_rows, adjacency_weight)
        except OverflowError:
            continue
        best = annealer.run(iterations)
        if best is None:
            continue
        _, hw, place = best
        big_rows = []
        for row in range(num_rows):
            subs = []
            for sub in range(SUBS_PER_ROW):
                members = [c for c in range(len(checks)) if place[c] == (row, sub)]
                if members:
                    subs.append(members)
            if subs:
                big_rows.append(subs)
        return Packing(hw, big_rows)
    raise RuntimeError("no conflict-free packing found")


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
