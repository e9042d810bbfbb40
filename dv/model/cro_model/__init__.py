from . import layout
from .toeplitz import digest128, toeplitz, toeplitz_bytes
