# =============================================================================
# __init__.py : Penzance-TPC bit-exact reference model
# =============================================================================
"""Transaction-level reference model of Penzance-TPC, written from the
Penzance-TPC specification and interface documents.

Modules:

* ``config``      block configuration, build constants and reset values
* ``code``        field tables, H columns, eBCH and product encoders
* ``channel``     QPSK over AWGN on named seeds, 5-bit quantizer
* ``grid``        block grid, input beats and line streams of every stage
* ``engine``      fixed-point half-iteration over lines (vectorised and scalar)
* ``decoder``     link decode of a block and the output stage
* ``timing``      input framing, due cycles, release and output FIFO
* ``terminal``    terminal build decode, pass schedule and input slots
* ``floatmodel``  floating-point Chase-Pyndiah decoder for the accuracy run
* ``comb``        soft-combining buffers, outcomes and rules of both builds

Put ``dv/model`` on ``sys.path`` and ``import pzmodel``.
"""

from . import (channel, code, comb, config, decoder, engine, floatmodel, grid,  # noqa: F401
               terminal, timing)
from .config import BlockConfig, LineContext  # noqa: F401
