from dataclasses import dataclass, field

import numpy as np

from . import codec, crc, frontend


@dataclass
class EncodedBlock:
    e: int
    k0: int
    start: int
    codeword: np.ndarray = field(repr=False)


def segmentation(d):
    """Segmentation of a descriptor, with C and K' as software gave them."""
    l_tb = crc.tb_crc_length(d.tbs)
    if d.c > 1 and l_tb != crc.cb_crc_length(d.c):
        # the check admits C > 1 with a CRC16 transport block, but its code blocks would carry A + 24 bits
        raise ValueError(f"C = {d.c} with A = {d.tbs} <= {crc.CRC16_TBS_MAX}: the code blocks do not carry B bits")
    return codec.Segmentation(d.tbs, d.bg, d.tbs + l_tb, d.c, crc.cb_crc_length(d.c), d.kp, d.z)


def read_transport_block(mem, addr, tbs):
    """A bits at addr, first bit in the MSB of the first byte."""
    return np.unpackbits(np.frombuffer(mem.read(addr, tbs // 8), dtype=np.uint8))


def encode_blocks(d, payload):
    """Stream bits f of every code block in order, and each block's parameters."""
    seg = segmentation(d)
    blocks = codec.code_blocks(codec.attach_tb_crc(payload), seg)
    ncb = d.ncb_full
    k0 = frontend.k0(d.bg, d.z, ncb, d.rv)
    parts, info, start = [], [], 0
    for r in range(d.c):
        e = d.e_of(r)
        word = codec.ldpc_encode(blocks[r], d.bg, d.z)
        parts.append(codec.rate_match(word, seg, ncb, d.rv, d.qm, e))
        info.append(EncodedBlock(e, k0, start, word))
        start += e
    return np.concatenate(parts), info


def stream_bytes(stream):
    """ceil(G / 8) bytes of the output stream, the bits after G - 1 zero."""
    return np.packbits(np.asarray(stream, dtype=np.uint8)).tobytes()


def stream_llrs(data, count, magnitude):
    """LLR bytes of the first count stream bits, +magnitude for 0 and -magnitude for 1."""
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))[:count].astype(np.int64)
    if bits.size < count:
        raise ValueError(f"the stream holds {bits.size} bits, {count} are needed")
    return (((1 - 2 * bits) * magnitude) & 0xFF).astype(np.uint8).tobytes()
