import ctypes
import sys

# glibc gives the free top of the heap back to the system, and the model's block-sized buffers
# then fault it in again, for up to 1 s of system time in the largest cases; a pad keeps it
if sys.platform.startswith("linux"):
    try:
        ctypes.CDLL(None).mallopt(-2, 64 << 20)  # M_TOP_PAD
    except (OSError, AttributeError):
        pass
