"""Transaction-level model of Acanthus-FEC at its ports and registers."""

from . import constants
from .casefile import write
from .framing import ScenarioError
from .profile import Profile, cfg_word
from .scenario import Scenario

__all__ = ["Scenario", "ScenarioError", "Profile", "cfg_word", "constants", "write"]
