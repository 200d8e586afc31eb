# =============================================================================
# __init__.py : Chinle-LPM transaction-level reference model
# =============================================================================

from .commands import (
    CODE_FULL,
    CODE_MALFORMED,
    CODE_OK,
    CODE_QUOTA,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Command,
    Status,
    charge,
    hold_pages,
    is_malformed,
)
from .delta import DeltaEntries
from .pools import PoolState
from .routes import History, RouteTable, prefix_mask
from .registers import Registers, RegisterMap
from .rpf import NextHopPortTable, rpf_verdict

__all__ = [
    "CODE_FULL",
    "CODE_MALFORMED",
    "CODE_OK",
    "CODE_QUOTA",
    "OP_ADD",
    "OP_DELETE",
    "OP_MODIFY",
    "Command",
    "DeltaEntries",
    "History",
    "NextHopPortTable",
    "RegisterMap",
    "Registers",
    "RouteTable",
    "Status",
    "PoolState",
    "charge",
    "hold_pages",
    "is_malformed",
    "prefix_mask",
    "rpf_verdict",
]
