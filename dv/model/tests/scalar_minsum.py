"""Slow, loop-by-loop fixed-point iteration written from the equations, for checking the vector model."""

from acfmodel import minsum


def _sign(value):
    return -1 if value < 0 else 1


class ScalarIteration:
    """Lines, parallel classes and the bit update of both scalar decoders, point by point."""

    def __init__(self, code, fixed):
        self.code = code
        self.fixed = fixed
        self.lines = [set(int(p) for p in code.line_points[u]) for u in range(code.n)]
        self.parallel = [[v for v in range(code.n) if v != u and not (self.lines[u] & self.lines[v])] for u in range(code.n)]
        self.through = [[u for u in range(code.n) if j in self.lines[u]] for j in range(code.n)]

    def bit_update(self, line_value, chan, shortening, lambda8, term):
        """New working LLRs, where term(j, u, super_value) is bit j's term from line u."""
        fixed = self.fixed
        n = self.code.n
        new_llr = []
        for j in range(n):
            if j >= n - shortening:
                new_llr.append(fixed.llr_max)
                continue
            total = chan[j]
            for u in self.through[j]:
                super_value = sum(line_value[v] for v in self.parallel[u])
                super_value = max(-fixed.svn_max, min(fixed.svn_max, super_value))
                total += term(j, u, super_value)
            total = max(-fixed.update_max, min(fixed.update_max, total))
            magnitude = min(fixed.scale(abs(total), lambda8), fixed.llr_max)
            new_llr.append(-magnitude if total < 0 else magnitude)
        return new_llr


class ScalarMinSum(ScalarIteration):
    def __init__(self, code, fixed=minsum.DEFAULT_FIXED):
        super().__init__(code, fixed)

    def line_message(self, llr, u, tau8, skip=None):
        points = [p for p in self.lines[u] if p != skip]
        sign = 1
        for p in points:
            sign *= _sign(llr[p])
        magnitude = min(abs(llr[p]) for p in points)
        return sign * min(self.fixed.scale(magnitude, tau8), self.fixed.msg_mag_max)

    def iterate(self, llr, chan, shortening, tau8, lambda8):
        line_value = [self.line_message(llr, u, tau8) for u in range(self.code.n)]

        def term(j, u, super_value):
            extrinsic = self.line_message(llr, u, tau8, skip=j)
            magnitude = min(abs(extrinsic), self.fixed.scale(abs(super_value), tau8))
            return _sign(extrinsic) * _sign(super_value) * magnitude

        return self.bit_update(line_value, chan, shortening, lambda8, term)
