from .crc import crc_attach, crc_remainder, crc_remainder_bits
from .decoder import BlockResult, decode_batch, decode_block, float_decode, syndrome_zero
from .packing import joins, pack_counters, pack_slots
from .ratematch import (
    buffer_positions,
    combine,
    decoder_input,
    deinterleave,
    harq_region,
    interleave,
    rate_recover,
    stored_values,
)
from . import softbuf
from .softbuf import compress, decompress, footprint, pack_codes, unpack_codes
from .segment import MAX_CB, Segmentation, segment
from .tables import LIFTING_SIZES, base_graph, layer_order, set_index
from .system import (
    SLOT_DONE,
    SLOT_EMPTY,
    SLOT_HELD,
    SLOT_INVALID,
    BlockPrediction,
    Job,
    JobPrediction,
    Memory,
    SystemModel,
    completion_order_ok,
    norm_field,
    norm_table,
    pack_descriptor,
    pack_header,
    pack_status,
    unpack_descriptor,
    unpack_header,
    unpack_status,
)
from .encoder import (
    EncDescriptor,
    EncPrediction,
    enc_segment,
    encode_bits,
    ldpc_encode,
    pack_enc_header,
    predict_job,
    rate_match_block,
    unpack_enc_descriptor,
    unpack_enc_header,
)
from .ring import RingModel
