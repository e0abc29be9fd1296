# Butwal-GNN reference model

from . import arith, regs
from .desc import Descriptor, decode, validate, validate_pair
from .layer import (Graph, LayerResult, compute_layer, completion_record, destination_terms,
                    load_graph, run_layer)

__all__ = [
    "arith", "regs", "Descriptor", "decode", "validate", "validate_pair", "Graph", "LayerResult",
    "compute_layer", "completion_record", "destination_terms", "load_graph", "run_layer",
]
