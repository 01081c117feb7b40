from . import acq, cutoff, ingress, memory, preempt, svd

__all__ = ["acq", "cutoff", "ingress", "memory", "preempt", "svd"]
