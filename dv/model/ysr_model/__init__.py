from . import acq, memory, svd

__all__ = ["acq", "memory", "svd"]
