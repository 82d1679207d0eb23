"""Mordent-DMC testbench package."""

import sys

# Import galois with the simulator's assertion rewriter set aside. The rewriter
# would otherwise rewrite galois's numba-compiled functions, and numba then fails to
# type them.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
try:
    import galois  # noqa: F401
finally:
    sys.meta_path[0:0] = _rewriters
