"""Reference model of the Acanthus-FEC codes and decoders."""

from . import bits, codes, encoder, minsum, mlgd, table, tracking

__all__ = ["bits", "codes", "encoder", "minsum", "mlgd", "table", "tracking"]
