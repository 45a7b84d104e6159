import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
for folder in (HERE.parent, ROOT / "sw"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
