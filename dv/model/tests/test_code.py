# =============================================================================
# test_code.py : encoder, syndromes and status layout
# =============================================================================

import os
import re

import numpy as np
import pytest
import reedsolo

import decoder
from decoder import Code

TYPES_PKG = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "rbl_types_pkg.sv")


@pytest.mark.parametrize("build", ["255_239", "255_223"])
@pytest.mark.parametrize("fcr", [0, 1, 5, 120])
@pytest.mark.parametrize("poly", [0x11D, 0x187])
def test_encoder_matches_reedsolo(build, fcr, poly):
    code = Code(build, fcr, poly)
    codec = reedsolo.RSCodec(code.nsym, fcr=fcr, prim=poly, generator=2, c_exp=8)
    rng = np.random.default_rng(fcr + poly)
    for n_s in (255, 200, code.nsym + 1):
        messages = rng.integers(0, 256, (4, n_s - code.nsym))
        ours = code.encode(messages)
        for message, word in zip(messages, ours):
            assert list(codec.encode(bytearray(message.tolist()))) == word.tolist()
        assert not code.syndromes_tx(ours).any()


def test_status_layout_matches_package():
    with open(TYPES_PKG) as handle:
        text = handle.read()
    for name in ["STATUS_SUCCESS_BIT", "STATUS_FALLBACK_BIT", "STATUS_LEN_ERR_BIT",
                 "STATUS_SELECTED_BIT", "STATUS_VEC_LSB", "STATUS_COUNT_LSB", "REL_MAX",
                 "LLR_LANES"]:
        match = re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", text)
        assert match, name
        assert int(match.group(1)) == getattr(decoder, name), name
