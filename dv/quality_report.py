#!/usr/bin/env python3
import re
import statistics
import sys
from collections import defaultdict
from pathlib import Path

LINE = re.compile(r"^quality psnr_(?P<image>\w+?)_(?P<depth>\d+)b_(?P<rate>\d+)(?:_w(?P<width>\d+))? "
                  r"frame (?P<frame>\d+) "
                  r"psnr_rgb own (?P<own>[\d.]+|inf) ffmpeg (?P<ffmpeg>[\d.]+|inf)")
TARGETS = {(8, 128), (10, 160)}
MEDIAN_MIN = 40.0
IMAGE_MIN = 30.0
# Misses that the rate tables cannot remove. They still count against the target.
REASONS = {
    "noise": "independent samples, more information than the rate carries",
    "ich_thrash": "forty colours at one-pixel pitch, more information than the rate carries",
}


def main():
    results = Path(sys.argv[1])
    table = defaultdict(list)
    widths = defaultdict(dict)
    seen = 0
    for log in sorted(results.glob("*/*/log")):
        build = log.parent.parent.name
        for text in log.read_text(errors="replace").splitlines():
            if not text.startswith("quality "):
                continue
            match = LINE.match(text)
            if not match:
                sys.exit(f"quality report: cannot parse: {text}")
            seen += 1
            psnr = float(match["ffmpeg"])
            if match["width"]:
                widths[(build, match["image"])][int(match["width"])] = psnr
                continue
            table[(build, int(match["depth"]), int(match["rate"]))].append((psnr, match["image"]))
    if not seen:
        sys.exit("quality report: no quality lines found")

    misses = []
    print("build  depth  bpp_x16  images  median dB  min dB  target")
    for (build, depth, rate), values in sorted(table.items()):
        scores = [v[0] for v in values]
        median = statistics.median(scores)
        low = min(scores)
        target = ""
        if (depth, rate) in TARGETS:
            held = median >= MEDIAN_MIN and low >= IMAGE_MIN
            target = "met" if held else "missed"
        print(f"{build:<6} {depth:>5}  {rate:>7}  {len(scores):>6}  {median:>9.2f}  {low:>6.2f}  {target}")
        misses += [(build, depth, rate, image, psnr) for psnr, image in values if psnr < IMAGE_MIN]
    print(f"images below {IMAGE_MIN:.0f} dB:")
    for build, depth, rate, image, psnr in misses:
        reason = f" ({REASONS[image]})" if image in REASONS else ""
        print(f"  {build} {image} {depth}-bit at bpp_x16 {rate}: {psnr:.2f} dB{reason}")
    if not misses:
        print("  none")

    if widths:
        columns = sorted({width for row in widths.values() for width in row})
        print("PSNR dB at 8 bpp, 8-bit RGB, against slice width:")
        print("build  image       " + "".join(f"{width:>8}" for width in columns))
        for (build, image), row in sorted(widths.items()):
            cells = "".join(f"{row[width]:>8.2f}" if width in row else f"{'-':>8}" for width in columns)
            print(f"{build:<6} {image:<11} {cells}")


if __name__ == "__main__":
    main()
