"""Slow, loop-by-loop table-mode iteration written from the equations, for checking the vector model."""

from acfmodel import minsum, table


def _sign(value):
    return -1 if value < 0 else 1


class ScalarTable:
    def __init__(self, code):
        self.code = code
        self.fixed = minsum.DEFAULT_FIXED
        self.lines = [set(int(p) for p in code.line_points[u]) for u in range(code.n)]
        self.parallel = [[v for v in range(code.n) if v != u and not (self.lines[u] & self.lines[v])] for u in range(code.n)]
        self.through = [[u for u in range(code.n) if j in self.lines[u]] for j in range(code.n)]

    @staticmethod
    def forward(llr):
        return int(table.F[min(abs(llr), table.MAGNITUDE_MAX)])

    @staticmethod
    def inverse(phi_sum):
        return int(table.G[min(phi_sum, table.PHI_MAX)])

    def line_value(self, llr, u):
        sign = 1
        for p in self.lines[u]:
            sign *= _sign(llr[p])
        return sign * self.inverse(sum(self.forward(llr[p]) for p in self.lines[u]))

    def iterate(self, llr, chan, shortening, lambda8):
        fixed = self.fixed
        n = self.code.n
        line_value = [self.line_value(llr, u) for u in range(n)]
        new_llr = []
        for j in range(n):
            if j >= n - shortening:
                new_llr.append(fixed.llr_max)
                continue
            total = chan[j]
            for u in self.through[j]:
                super_value = sum(line_value[v] for v in self.parallel[u])
                super_value = max(-fixed.svn_max, min(fixed.svn_max, super_value))
                others = [p for p in self.lines[u] if p != j]
                sign = _sign(super_value)
                for p in others:
                    sign *= _sign(llr[p])
                phi_sum = sum(self.forward(llr[p]) for p in others) + self.forward(super_value)
                total += sign * self.inverse(phi_sum)
            total = max(-fixed.update_max, min(fixed.update_max, total))
            magnitude = min(fixed.scale(abs(total), lambda8), fixed.llr_max)
            new_llr.append(-magnitude if total < 0 else magnitude)
        return new_llr
