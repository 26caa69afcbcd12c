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
import re
import sys
fault, path = sys.argv[1], sys.argv[2]
text = open(path).read()
# each fault: a block to insert before an anchor line, and a connection to rewire to it
connect = None
if fault == "coefficient":
    # coefficient 0 of every H.265 sub-block that holds one comes out one too large
    anchor = "      rec_beat  = hevc_rec;\n"
    insert = ("      rec_beat  = hevc_rec;\n"
              "      if (!hevc_rec.hdr && hevc_rec.data[15:0] != '0)\n"
              "        rec_beat.data[15:0] = hevc_rec.data[15:0] + 16'd1;\n")
elif fault == "context":
    # the state written for context 84 has its low bit flipped on the way to the bank
    anchor = "  slp_ctx u_ctx (\n"
    insert = ("  slp_ctx_wr_t [1:0] ctx_wr_planted;\n\n"
              "  always_comb begin\n"
              "    ctx_wr_planted = ctx_wr_i;\n"
              "    if (ctx_wr_i[0].addr == CtxW'(84))\n"
              "      ctx_wr_planted[0].state[0] = !ctx_wr_i[0].state[0];\n"
              "  end\n\n"
              "  slp_ctx u_ctx (\n")
    connect = (r"(\.wr_i\s*)\(ctx_wr_i\)", r"\1(ctx_wr_planted)")
elif fault == "bins":
    # the completion record counts one regular bin too many
    anchor = "  slp_job #(\n"
    insert = ("  slp_job_stats_t stats_planted;\n\n"
              "  always_comb begin\n"
              "    stats_planted = stats_i;\n"
              "    stats_planted.regular_bins = stats_i.regular_bins + 32'd1;\n"
              "  end\n\n"
              "  slp_job #(\n")
    connect = (r"(\.stats_i\s*)\(stats_i\)", r"\1(stats_planted)")
else:
    sys.exit("unknown fault " + fault)
if anchor not in text:
    sys.exit(path + " no longer has the line that the fault " + fault + " changes")
text = text.replace(anchor, insert, 1)
if connect:
    text, count = re.subn(connect[0], connect[1], text, count=1)
    if count != 1:
        sys.exit(path + " no longer has the connection that the fault " + fault + " rewires")
open(path, "w").write(text)
PY
echo "planted $fault in $top"
