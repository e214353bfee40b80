import numpy as np

NORM_FACTORS = {0: 1.0, 1: 0.875, 2: 0.75, 3: 0.625}


class LayeredMinSum:
    """Floating-point normalized min-sum, row-layered in table order.

    Rows are given as lists of checks, each check a list of variables. The
    checks of a row must be variable-disjoint, so a row is updated at once.
    Messages are unbounded. Every stored R starts at zero, and a job stops at
    the first sweep whose hard decision e (posterior < 0) gives H e = s.
    """

    def __init__(self, rows, num_vars, num_checks, alpha=0.75):
        if alpha not in NORM_FACTORS.values():
            raise ValueError(f"unsupported normalization {alpha}")
        self.alpha = alpha
        self.num_vars = num_vars
        self.layout = []
        for row in rows:
            width = max(len(cols) for _, cols in row)
            index = np.zeros((len(row), width), dtype=np.int64)
            mask = np.zeros((len(row), width), dtype=bool)
            for k, (_, cols) in enumerate(row):
                if len(cols) < 2:
                    raise ValueError("check of weight below 2")
                index[k, :len(cols)] = cols
                mask[k, :len(cols)] = True
            flat = index[mask]
            if len(set(flat.tolist())) != flat.size:
                raise ValueError("checks of a row share a variable")
            self.layout.append((np.array([c for c, _ in row]), index, mask))
        self.h = np.zeros((num_checks, num_vars), dtype=np.int64)
        for row in rows:
            for c, cols in row:
                self.h[c, cols] = 1

    def decode(self, syndromes, llr, max_iter, posteriors=False):
        """Decode a batch; returns success, sweeps and hard decisions per job,
        and with posteriors set also the posteriors of each job's last sweep."""
        syndromes = np.asarray(syndromes, dtype=np.int64)
        jobs = syndromes.shape[0]
        posterior = np.tile(np.asarray(llr, dtype=np.float64), (jobs, 1))
        messages = [np.zeros((jobs,) + mask.shape) for _, _, mask in self.layout]
        success = np.zeros(jobs, dtype=bool)
        sweeps = np.full(jobs, max_iter, dtype=np.int64)
        decision = np.zeros((jobs, self.num_vars), dtype=np.uint8)
        final = posterior.copy()

        for sweep in range(1, max_iter + 1):
            for (checks, index, mask), stored in zip(self.layout, messages):
                q = posterior[:, index] - stored
                magnitude = np.where(mask, np.abs(q), np.inf)
                negative = (q < 0) & mask
                first = np.argmin(magnitude, axis=2)
                min1 = np.take_along_axis(magnitude, first[..., None], axis=2)
                np.put_along_axis(magnitude, first[..., None], np.inf, axis=2)
                min2 = magnitude.min(axis=2, keepdims=True)
                is_first = np.arange(mask.shape[1]) == first[..., None]
                parity = (syndromes[:, checks] + negative.sum(axis=2)) % 2
                sign = parity[..., None].astype(bool) ^ negative
                size = self.alpha * np.where(is_first, min2, min1)
                update = np.where(mask, np.where(sign, -size, size), 0.0)
                stored[...] = update
                posterior[:, index[mask]] = (q + update)[:, mask]

            hard = (posterior < 0).astype(np.int64)
            satisfied = np.all((hard @ self.h.T) % 2 == syndromes, axis=1)
            newly = satisfied & ~success
            sweeps[newly] = sweep
            decision[newly] = hard[newly]
            final[newly] = posterior[newly]
            success |= satisfied
            if success.all():
                break
        decision[~success] = (posterior[~success] < 0)
        if posteriors:
            final[~success] = posterior[~success]
            return success, sweeps, decision, final
        return success, sweeps, decision


def llr(probability):
    return float(np.log((1.0 - probability) / probability))


def logical_failure(residual, logical_sets):
    return any(int(residual[list(cols)].sum()) % 2 for cols in logical_sets)
