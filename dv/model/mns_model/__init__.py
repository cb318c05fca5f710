"""Minas-RMT reference model"""

from . import constants
from .admission import ADMIT_FULL, ADMIT_OK, ADMIT_QUOTA, AdmissionAmbiguous
from .block import BlockModel, Launch, Outcome
from .egress import EgressScheduler
from .records import Record, RecordDecoder, format_image, parse_image, read_image, write_image
from .stage import StatefulUpdate, h3_hash

__all__ = [
    "ADMIT_FULL",
    "ADMIT_OK",
    "ADMIT_QUOTA",
    "AdmissionAmbiguous",
    "BlockModel",
    "EgressScheduler",
    "Launch",
    "Outcome",
    "Record",
    "StatefulUpdate",
    "RecordDecoder",
    "constants",
    "format_image",
    "h3_hash",
    "parse_image",
    "read_image",
    "write_image",
]
