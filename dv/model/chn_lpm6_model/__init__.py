# =============================================================================
# __init__.py : IPv6 engine transaction-level reference model
# =============================================================================

from chn_model.commands import (
    CODE_FULL,
    CODE_MALFORMED,
    CODE_NAMES,
    CODE_OK,
    CODE_QUOTA,
    OP_ADD,
    OP_DELETE,
    OP_MODIFY,
    Status,
)

from .commands import (
    MAX_LEN,
    Command,
    format_address,
    format_prefix,
    is_malformed,
    malformed_reason,
    prefix_mask,
)
from .delta import DeltaTable
from .pools import NUM_POOLS, PoolBounds, PoolState, hold_pages, pool_name, pool_pages, stage_of_len
from .registers import RegisterMap, Registers
from .routes import RouteTable
from .updates import DeltaBounds, StatusRules

__all__ = [
    "CODE_FULL",
    "CODE_MALFORMED",
    "CODE_NAMES",
    "CODE_OK",
    "CODE_QUOTA",
    "MAX_LEN",
    "NUM_POOLS",
    "OP_ADD",
    "OP_DELETE",
    "OP_MODIFY",
    "Command",
    "DeltaBounds",
    "DeltaTable",
    "PoolBounds",
    "PoolState",
    "RegisterMap",
    "Registers",
    "RouteTable",
    "Status",
    "StatusRules",
    "format_address",
    "format_prefix",
    "hold_pages",
    "is_malformed",
    "malformed_reason",
    "pool_name",
    "pool_pages",
    "prefix_mask",
    "stage_of_len",
]
