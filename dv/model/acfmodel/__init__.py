"""Reference model of the Acanthus-FEC codes and decoders."""

from . import bits, codes, encoder, minsum, mlgd

__all__ = ["bits", "codes", "encoder", "minsum", "mlgd"]
