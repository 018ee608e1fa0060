# ============================================================================
# __init__.py : Astoria-MBIST transaction-level reference model
# ============================================================================
from .config import cluster, load_clusters
from .orders import PendingSpec
from .program import Registers, check_start, expand
from .run import Case, parse_case, run, run_file
from .sram import Fault, Sram
