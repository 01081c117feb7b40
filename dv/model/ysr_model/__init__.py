from . import acq, cutoff, ingress, memory, svd

__all__ = ["acq", "cutoff", "ingress", "memory", "svd"]
