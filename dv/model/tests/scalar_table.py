"""Slow, loop-by-loop table-mode iteration written from the equations, for checking the vector model."""

from acfmodel import minsum, table
from scalar_minsum import ScalarIteration, _sign


class ScalarTable(ScalarIteration):
    def __init__(self, code):
        super().__init__(code, minsum.DEFAULT_FIXED)

    # Our own saturating lookups rather than the model's, which this class checks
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
        line_value = [self.line_value(llr, u) for u in range(self.code.n)]

        def term(j, u, super_value):
            others = [p for p in self.lines[u] if p != j]
            sign = _sign(super_value)
            for p in others:
                sign *= _sign(llr[p])
            phi_sum = sum(self.forward(llr[p]) for p in others) + self.forward(super_value)
            return sign * self.inverse(phi_sum)

        return self.bit_update(line_value, chan, shortening, lambda8, term)
