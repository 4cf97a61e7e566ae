from dataclasses import dataclass, field

import btmodel


@dataclass
class Descriptor:
    tag: int = 0
    harq_slot: int = 0
    bg2: int = 0
    new_data: int = 1
    harq_en: int = 0
    et_en: int = 1
    adapt_en: int = 0
    tbs: int = 0
    g: int = 0
    qm: int = 2
    layers: int = 1
    rv: int = 0
    iter_limit: int = 8
    harq_fmt: int = 0
    harq_scale: int = 0
    tbs_lbrm: int = 0
    soft_addr: int = 0
    out_addr: int = 0
    status_addr: int = 0
    harq_addr: int = 0
    norm: list = field(default_factory=lambda: [12] * 16)

    def pack(self):
        return btmodel.pack_descriptor(self)

    def segment(self):
        """The model's job parameters, with the soft buffer's format and size (seg.harq_bytes is S)."""
        return btmodel.segment(self.tbs, self.bg2, self.g, self.qm, self.layers, self.rv, self.tbs_lbrm,
                               iter_limit=self.iter_limit, harq_fmt=self.harq_fmt, harq_scale=self.harq_scale)


def unpack_block_status(word):
    return btmodel.unpack_status(word)


def unpack_header(raw):
    return btmodel.unpack_header(raw)
