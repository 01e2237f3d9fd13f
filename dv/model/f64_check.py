#!/usr/bin/env python3
import argparse
import json
import sys

import ml_dtypes
import numpy as np

LABELS = ["<=0.5", "<=1", "<=2", "<=3", "<=4", ">4"]
WITHIN_TWO_TARGET = 0.999
WORST_SHOWN = 12


def decode(hex_text, fmt):
    raw = bytes.fromhex(hex_text)
    with np.errstate(invalid="ignore"):
        if fmt == "fp8":
            return np.frombuffer(raw, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
        return np.frombuffer(raw, dtype="<u2").view(ml_dtypes.bfloat16).astype(np.float64)


def fp32(hex_text):
    return float(np.array([int(hex_text, 16)], dtype=np.uint32).view(np.float32)[0])


def reference(job):
    d, g = job["d"], job["g"]
    query = decode(job["query"], "bf16").reshape(g, d)
    keys = decode(job["keys"], job["fmt"]).reshape(-1, d)
    values = decode(job["values"], job["fmt"]).reshape(-1, d)
    out = np.zeros((g, d))
    magnitude = np.zeros((g, d))
    if keys.shape[0] == 0:
        return out, magnitude

    with np.errstate(invalid="ignore", over="ignore"):
        scores = query @ keys.T * fp32(job["k_scale"]) / np.sqrt(d)
    v_scale = fp32(job["v_scale"])
    for head in range(g):
        score = scores[head]
        if np.any(np.isnan(score) | (score == np.inf)):
            out[head] = np.nan
            continue

        # A token scored minus infinity has no weight at all, whatever its value holds
        attended = np.isfinite(score)
        if not attended.any():
            continue
        weights = np.exp(score[attended] - score[attended].max())
        rows = values[attended]

        # A weight that underflows in float64 is still above zero, so its token passes NaN and
        # infinity on and nothing else
        live = weights > 0
        with np.errstate(invalid="ignore", over="ignore"):
            tiny = rows[~live]
            total = weights[live] @ rows[live] + np.where(np.isfinite(tiny), 0.0, tiny).sum(axis=0)
            scale = v_scale / weights.sum()
            out[head] = total * scale
            magnitude[head] = weights[live] @ np.abs(rows[live]) * abs(scale)
    return out, magnitude


def bf16_ulp(value):
    _, exponent = np.frexp(value)
    exponent = np.where(value == 0, -133, np.maximum(exponent - 8, -133))
    return np.ldexp(1.0, exponent)


def main():
    parser = argparse.ArgumentParser(description="Compare model outputs with float64 attention.")
    parser.add_argument("files", nargs="+", metavar="FILE")
    parser.add_argument("--report", metavar="PATH")
    args = parser.parse_args()

    histogram = np.zeros(len(LABELS), dtype=np.int64)
    special = []
    worst = []
    jobs = 0
    for path in args.files:
        with open(path) as stream:
            for line in stream:
                if not line.strip():
                    continue
                job = json.loads(line)
                jobs += 1
                ref, magnitude = reference(job)
                out = decode(job["out"], "bf16").reshape(ref.shape)

                # A NaN or an infinity in the reference must be matched exactly
                finite = np.isfinite(ref)
                same_special = (np.isnan(ref) & np.isnan(out)) | (np.isinf(ref) & (out == ref))
                for head, elem in zip(*np.nonzero(~finite & ~same_special)):
                    special.append((job["name"], head, elem, ref[head, elem], out[head, elem]))

                with np.errstate(invalid="ignore", over="ignore"):
                    distance = np.abs(out - ref) / bf16_ulp(np.where(finite, ref, 1.0))
                distance = np.where(np.isfinite(distance) & finite, distance, np.inf)
                distance = np.where(same_special, 0.0, distance)
                bins = np.where(distance <= 0.5, 0, np.minimum(np.ceil(distance), 5)).astype(np.int64)
                histogram += np.bincount(bins.ravel(), minlength=len(LABELS))

                order = np.argsort(distance, axis=None)[::-1][:WORST_SHOWN]
                for flat in order:
                    head, elem = np.unravel_index(flat, ref.shape)
                    with np.errstate(divide="ignore", invalid="ignore"):
                        condition = magnitude[head, elem] / abs(ref[head, elem])
                    worst.append((distance[head, elem], job["name"], head, elem, ref[head, elem],
                                  out[head, elem], condition))

    total = int(histogram.sum())
    within_two = int(histogram[:3].sum())
    beyond_four = int(histogram[5])
    fraction = within_two / total if total else 0.0
    passed = total > 0 and fraction >= WITHIN_TWO_TARGET and beyond_four == 0

    lines = [f"jobs {jobs}, elements {total}"]
    lines.append("distance (BF16 ulp)  elements  share")
    for label, count in zip(LABELS, histogram):
        share = count / total if total else 0.0
        lines.append(f"{label:>19}  {int(count):>8}  {share:.6f}")
    lines.append(f"within 2 ulp {fraction:.6f} (target {WITHIN_TWO_TARGET}), beyond 4 ulp {beyond_four}")
    lines.append(f"NaN or infinite float64 values not matched: {len(special)}")
    for name, head, elem, value, seen in special[:WORST_SHOWN]:
        lines.append(f"  {name} head {head} elem {elem}: float64 {float(value)}, output {float(seen)}")
    lines.append("worst elements (condition is sum |p v| / |sum p v|):")
    worst.sort(key=lambda item: -item[0])
    for dist, name, head, elem, value, seen, condition in worst[:WORST_SHOWN]:
        lines.append(f"  {dist:8.3f} ulp  {name} head {head} elem {elem}: float64 {value:.9e}, "
                     f"output {seen:.9e}, condition {condition:.3g}")
    lines.append("PASS" if passed else "FAIL")

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w") as stream:
            stream.write(text)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
