import sys
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
for folder in ("model", "tb"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))
