"""Model test setup"""

import os
import sys

MODEL = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
REPOSITORY = os.path.dirname(os.path.dirname(MODEL))
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
