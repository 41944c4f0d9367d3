"""Decoder transaction model."""

from . import regmap
from .engine import Commit, EngineModel
from .geometry import BOUNDARY, DIRS, NONE, TYPE_X, TYPE_Z, Geometry
from .noise import NoiseSession, make_noise_session
from .records import CommitRecord, EndRecord, pack_slot, unpack_record
from .session import LARGE, SMALL, DecBuild, DecoderModel
from .window import WindowResult, decode_window
