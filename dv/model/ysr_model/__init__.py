from . import acq, ingress, memory, svd

__all__ = ["acq", "ingress", "memory", "svd"]
