from .nr import Code, ConstructionError, Leaf, Mode, construct, construct_raw, select_n

__all__ = ["Code", "ConstructionError", "Leaf", "Mode", "construct", "construct_raw", "select_n"]
