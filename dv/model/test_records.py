"""Record layouts against the shared package and the descriptor checks."""

import pathlib
import re
import unittest

import records as rec
import rscode
from records import Descriptor, Status

PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "bth_pkg.sv"
TYPE_WIDTHS = {"ctx_t": 4, "profile_idx_t": 3, "desc_mask_t": 32, "logic": 1}


def struct_fields(text, name):
    """Field name to (low bit, width) of a packed struct, declared MSB first."""
    end = re.search(r"\}\s*" + name + ";", text).start()
    start = text.rindex("typedef struct packed {", 0, end)
    body = text[start + len("typedef struct packed {"):end]
    fields = []
    for kind, msb, lsb, field in re.findall(r"(\w+)\s*(?:\[(\d+):(\d+)\])?\s+(\w+);", body):
        width = int(msb) - int(lsb) + 1 if msb else TYPE_WIDTHS[kind]
        fields.append((field, width))
    layout = {}
    low = 0
    for field, width in reversed(fields):
        layout[field] = (low, width)
        low += width
    return layout


class RecordsTest(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        cls.package = PACKAGE.read_text()

    def test_status_word0_matches_the_package(self):
        layout = struct_fields(self.package, "status_word0_t")
        layout["soft"] = layout.pop("soft_path")
        self.assertEqual(layout, rec.STATUS_W0_FIELDS)

    def test_descriptor_word0_matches_the_package(self):
        layout = struct_fields(self.package, "desc_word0_t")
        expected = {"op": (0, 4), "profile": (4, 3), "park": (7, 1), "ctx": (8, 4), "reserved": (12, 4),
                    "user_tag": (16, 16), "mask": (32, 32)}
        self.assertEqual(layout, expected)
        desc = Descriptor(op=3, profile=5, park=1, ctx=9, reserved=2, user_tag=0xBEEF, mask=0x80000001)
        self.assertEqual(desc.word0(), 0x80000001_BEEF_29D3)

    def test_result_and_reason_codes_match_the_package(self):
        for name, value in re.findall(r"(RES_\w+)\s*=\s*8'h([0-9A-Fa-f]+)", self.package):
            self.assertEqual(getattr(rec, name), int(value, 16), name)
        for name, value in re.findall(r"(MAL_\w+)\s*=\s*8'h([0-9A-Fa-f]+)", self.package):
            self.assertEqual(getattr(rec, name), int(value, 16), name)

    def test_pack_round_trip(self):
        status = Status(result=1, detail=0, user_tag=0x1234, errors=7, erasures=3, ctx=0, soft=0, gd=0,
                        desc_index=4095)
        self.assertEqual(Status.from_words(*status.words()), status)
        desc = Descriptor(op=2, profile=1, user_tag=9, mask=0xF000, src=0x1234, dst=0xFFFF_FFFF)
        self.assertEqual(Descriptor.unpack(desc.pack()), desc)
        self.assertEqual(len(desc.pack()), rec.DESC_BYTES)
        self.assertEqual(len(status.pack()), rec.STATUS_BYTES)

    def test_malformed_checks_in_order(self):
        held = rscode.Profile(n=255, check=32, punct=0xF000)
        invalid = rscode.Profile(n=20, check=32)
        cases = [
            (Descriptor(op=0, reserved=1), held, rec.MAL_OPCODE),
            (Descriptor(op=1, reserved=1, src=1 << 40), held, rec.MAL_RESERVED),
            (Descriptor(op=2, park=1, mask=0x1000), held, rec.MAL_RESERVED),
            (Descriptor(op=3, ctx=2), held, rec.MAL_RESERVED),
            (Descriptor(op=3, park=1, ctx=2), held, rec.MAL_NONE),
            (Descriptor(op=3, mask=1), held, rec.MAL_RESERVED),
            (Descriptor(op=1, rel=8), held, rec.MAL_RESERVED),
            (Descriptor(op=1, src=1 << 32), invalid, rec.MAL_PROFILE),
            (Descriptor(op=4, src=1 << 32), invalid, rec.MAL_PROFILE),
            (Descriptor(op=4, src=1 << 32), held, rec.MAL_ADDRESS),
            (Descriptor(op=2, dst=1 << 33), held, rec.MAL_ADDRESS),
            (Descriptor(op=2), held, rec.MAL_MASK_EMPTY),
            (Descriptor(op=4), held, rec.MAL_MASK_EMPTY),
            (Descriptor(op=2, mask=0x1), held, rec.MAL_MASK_NOT_HELD),
            (Descriptor(op=2, mask=0x3000), held, rec.MAL_NONE),
        ]
        for desc, profile, detail in cases:
            self.assertEqual(rec.malformed_detail(desc, profile), detail, desc)


if __name__ == "__main__":
    unittest.main()
