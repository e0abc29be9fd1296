# Seeded synthetic graphs

from .generators import (batch_of_small, citation_like, power_law, to_csc, uniform_degree,
                         varied_degree)

__all__ = ["batch_of_small", "citation_like", "power_law", "to_csc", "uniform_degree",
           "varied_degree"]
