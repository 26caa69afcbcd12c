#!/bin/sh
# Copies the RTL to a folder of its own and plants one fault in the copy of the
# decoder's top level or of the core it shares with the encoder, so that a test
# can show that the scoreboard catches it.
# usage: plant_fault.sh coefficient|context|bins FOLDER
set -e
fault=$1
out=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
rm -rf "$out"
mkdir -p "$out"
cp -r "$root/rtl" "$out/rtl"
ln -s "$root/dv" "$out/dv"
ln -s "$root/sw" "$out/sw"
if [ "$fault" = coefficient ]; then
  top="$out/rtl/top/slp_cabac_dec.sv"
else
  top="$out/rtl/top/slp_core.sv"
fi

python3 - "$fault" "$top" <<'PY'
import sys
fault, path = sys.argv[1], sys.argv[2]
text = open(path).read()
if fault == "coefficient":
    # coefficient 0 of every H.265 sub-block that holds one comes out one too large
    old = "      rec_beat  = hevc_rec;\n"
    new = ("      rec_beat  = hevc_rec;\n"
           "      if (!hevc_rec.hdr && hevc_rec.data[15:0] != '0)\n"
           "        rec_beat.data[15:0] = hevc_rec.data[15:0] + 16'd1;\n")
elif fault == "context":
    # the state written for context 84 has its low bit flipped on the way to the bank
    old = "  slp_ctx u_ctx (\n"
    new = ("  slp_ctx_wr_t [1:0] ctx_wr_planted;\n\n"
           "  always_comb begin\n"
           "    ctx_wr_planted = ctx_wr_i;\n"
           "    if (ctx_wr_i[0].addr == CtxW'(84))\n"
           "      ctx_wr_planted[0].state[0] = !ctx_wr_i[0].state[0];\n"
           "  end\n\n"
           "  slp_ctx u_ctx (\n")
    text = text.replace("      .wr_i          (ctx_wr_i),", "      .wr_i          (ctx_wr_planted),", 1)
elif fault == "bins":
    # the completion record counts one regular bin too many
    old = "  assign stats.regular_bins = regular_bins_i;\n"
    new = "  assign stats.regular_bins = regular_bins_i + 32'd1;\n"
else:
    sys.exit("unknown fault " + fault)
if old not in text or (fault == "context" and "ctx_wr_planted)" not in text):
    sys.exit(path + " no longer has the line that the fault " + fault + " changes")
open(path, "w").write(text.replace(old, new, 1))
PY
echo "planted $fault in $top"
