#!/usr/bin/env bash
# Writes one-frame raw test pictures from ffmpeg's lavfi sources
set -euo pipefail

out_dir=${1:-build/pics}
mkdir -p "$out_dir"
command -v ffmpeg >/dev/null || { echo "gen_pictures: ffmpeg not found" >&2; exit 1; }

# name, size, lavfi source graph
# Every random source has a fixed seed or fixed points, so the files are the same on every run
pictures=(
  "testsrc2 64x64 testsrc2=size=64x64"
  "flat 64x64 color=c=0x808080:size=64x64"
  "smpte 128x64 smptehdbars=size=128x64"
  "mandel 64x128 mandelbrot=size=64x128"
  "life 208x112 life=size=208x112:mold=10:ratio=0.4:seed=7,format=gray,format=yuv444p"
  "cellauto 128x128 cellauto=size=128x128:rule=30:seed=3"
  "noise 352x288 color=size=352x288,format=yuv420p10le,geq=lum='random(1)*1023':cb='random(2)*1023':cr='random(3)*1023'"
  "noise 64x64 color=size=64x64,format=yuv420p10le,geq=lum='random(1)*1023':cb='random(2)*1023':cr='random(3)*1023'"
  "gradients 1280x720 gradients=size=1280x720:x0=100:y0=50:x1=1200:y1=700:c0=0x1040c0:c1=0xf0a020:c2=0x30e060:nb_colors=3:speed=0,noise=alls=12:allf=u:all_seed=5"
)

for entry in "${pictures[@]}"; do
  read -r name size graph <<<"$entry"

  for format in yuv420p p010le; do
    suffix=$([[ $format == p010le ]] && echo p010 || echo planar8)
    file="$out_dir/${name}_${size}_${suffix}.yuv"
    ffmpeg -hide_banner -loglevel error -y -f lavfi -i "$graph" -frames:v 1 \
      -f rawvideo -pix_fmt "$format" "$file"
  done
done
