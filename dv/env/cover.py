"""Cover points of the test plans"""

import json
from pathlib import Path

# Written to the test's build folder, which is the simulator's working folder
HITS_FILE = Path("cover_points.json")
_hits = {}


def cover(name, condition=True):
    """Count the named cover point of the test plan when the condition holds."""
    if not condition:
        return
    _hits[name] = _hits.get(name, 0) + 1
    HITS_FILE.write_text(json.dumps(_hits, indent=1, sort_keys=True) + "\n")
