# ============================================================================
# __init__.py : Astoria-PSN transaction-level reference model
# ============================================================================
from .config import NodeCfg, RowCfg, parse_include, row
from .core import CoreModel
from .network import ModelError, Network
from .scenario import Scenario, ScenarioError
