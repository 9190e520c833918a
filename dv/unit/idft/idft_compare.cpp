#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "kt_model.h"

namespace {

struct frame_t {
  std::string group, kind;
  int rb_count = 0;
  std::vector<int32_t> in, expected, model;  // I and Q interleaved
};

bool fail(const std::string &message) {
  std::printf("idft compare: %s\n", message.c_str());
  return false;
}

// CASE FILE
bool read_cases(const std::string &path, std::vector<frame_t> &frames, std::string &single) {
  std::ifstream file(path);
  if (!file) return fail("cannot open " + path);
  std::string line, group;
  int line_number = 0;
  bool ended = false;
  while (std::getline(file, line)) {
    line_number++;
    std::istringstream fields(line);
    std::string word;
    if (!(fields >> word)) continue;
    if (ended) return fail(path + " has text after E");
    if (word == "E") {
      ended = true;
      continue;
    }
    if (word == "G") {
      int stall, count;
      if (!(fields >> group >> stall >> count)) return fail("unparsed group line " + std::to_string(line_number));
      if (group == "single") single = std::to_string(frames.size());
      continue;
    }
    if (word == "F") {
      frame_t frame;
      int tag;
      if (!(fields >> frame.rb_count >> tag >> frame.kind)) return fail("unparsed frame line " + std::to_string(line_number));
      frame.group = group;
      frames.push_back(frame);
      continue;
    }
    long values[4];
    std::istringstream point(line);
    if (frames.empty() || !(point >> values[0] >> values[1] >> values[2] >> values[3]))
      return fail("unparsed point line " + std::to_string(line_number));
    frames.back().in.push_back(int32_t(values[0]));
    frames.back().in.push_back(int32_t(values[1]));
    frames.back().expected.push_back(int32_t(values[2]));
    frames.back().expected.push_back(int32_t(values[3]));
  }
  if (!ended || frames.empty()) return fail(path + " ends early");
  for (size_t f = 0; f < frames.size(); f++)
    if (frames[f].in.size() != size_t(2 * 12 * frames[f].rb_count))
      return fail("frame " + std::to_string(f) + " has " + std::to_string(frames[f].in.size() / 2) + " points for N_RB " +
                  std::to_string(frames[f].rb_count));
  return true;
}

bool read_outputs(const std::string &path, std::vector<int32_t> &values) {
  std::ifstream file(path);
  if (!file) return fail("cannot open " + path);
  std::string line;
  int line_number = 0;
  while (std::getline(file, line)) {
    line_number++;
    std::istringstream fields(line);
    long re, im;
    std::string extra;
    if (line.find_first_not_of(" \t\r") == std::string::npos) continue;
    if (!(fields >> re >> im) || (fields >> extra)) return fail("unparsed line " + std::to_string(line_number) + " of " + path);
    values.push_back(int32_t(re));
    values.push_back(int32_t(im));
  }
  return true;
}

// COMPARISON
// Prints the first differing point of the frame and returns the number of differing points.
int compare_frame(int number, const frame_t &frame, const int32_t *other, const char *other_name) {
  int differing = 0, first = -1;
  const int points = 12 * frame.rb_count;
  for (int n = 0; n < points; n++)
    if (frame.model[2 * n] != other[2 * n] || frame.model[2 * n + 1] != other[2 * n + 1]) {
      if (first < 0) first = n;
      differing++;
    }
  if (differing)
    std::printf("idft compare: frame %d (%s, N_RB %d, M %d, %s) differs at %d points, first at point %d: "
                "C++ model (%d, %d), %s (%d, %d)\n",
                number, frame.group.c_str(), frame.rb_count, points, frame.kind.c_str(), differing, first,
                frame.model[2 * first], frame.model[2 * first + 1], other_name, other[2 * first], other[2 * first + 1]);
  return differing;
}

// OWN CASES
// Inputs that concentrate the transform in one output, where a padding stage meets a full frame
// and where the output saturates, and inputs that gather their energy into the partial sums of
// one stage. The file has the groups the testbench needs for its reset test.
std::vector<int32_t> concentrated(const std::string &kind, int points, std::mt19937_64 &rng) {
  std::vector<int32_t> in(2 * points);
  const int bin = int(rng() % uint64_t(points));
  const double phase = 2 * M_PI * double(rng() % 4096) / 4096;
  std::normal_distribution<double> noise(0.0, 4.0);

  // gathered: a full-scale tone on the L_s inputs of one butterfly group of stage s
  int stride = 1;
  if (kind.rfind("gather", 0) == 0) {
    int32_t radix[KT_MODEL_IDFT_STAGES];
    kt_model_idft_radices(points / 12, radix);
    int span = 1;
    for (int s = 0; s < kind.back() - '0'; s++) span *= radix[s];
    stride = points / span;
  }

  for (int k = 0; k < points; k++) {
    double angle = phase - 2 * M_PI * double(int64_t(bin) * k % points) / points;
    for (int c = 0; c < 2; c++) {
      double wave = c ? std::sin(angle) : std::cos(angle);
      if (kind == "spike") in[2 * k + c] = int32_t(std::lround(30000 / std::sqrt(double(points)) * wave));
      else if (kind.rfind("gather", 0) == 0)
        in[2 * k + c] = k % stride != bin % stride
                            ? int32_t(std::lround(noise(rng)))
                            : int32_t(std::lround(std::min(32767.0, std::max(-32767.0, 32767.0 * std::sqrt(2.0) * wave))));
      else if (kind == "tone") in[2 * k + c] = wave >= 0 ? 32767 : -32767;
      else in[2 * k + c] = c ? -32767 : 32767;
    }
  }
  return in;
}

bool generate(const std::string &dir, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<int> counts;
  for (int rb = 1; rb <= 270; rb++) {
    int32_t radix[KT_MODEL_IDFT_STAGES];
    if (kt_model_idft_radices(rb, radix) >= 0) counts.push_back(rb);
  }
  struct group_t {
    std::string name;
    std::vector<std::pair<int, std::string>> frames;
  };
  std::vector<group_t> groups(6);
  groups[0].name = "spike";
  groups[1].name = "saturate";
  groups[2] = {"single", {{270, "spike"}}};
  groups[3] = {"steady", {{270, "tone"}, {270, "spike"}, {270, "full"}, {270, "spike"}}};
  groups[4] = {"change", {{270, "tone"}, {1, "spike"}, {256, "tone"}, {75, "tone"}, {2, "full"}, {243, "spike"},
                          {5, "tone"}, {250, "spike"}}};
  groups[5] = {"gather", {{256, "gather3"}, {225, "gather3"}}};
  for (size_t index = 0; index < counts.size(); index++) {
    const int rb = counts[index];
    groups[0].frames.push_back({rb, "spike"});
    groups[1].frames.push_back({rb, "tone"});
    groups[1].frames.push_back({rb, "full"});
    groups[5].frames.push_back({rb, "gather" + std::to_string(1 + index % 3)});
  }

  std::ofstream file(dir + "/cases.txt");
  if (!file) return fail("cannot write " + dir + "/cases.txt");
  int frames = 0;
  for (const group_t &group : groups) {
    file << "G " << group.name << " 0 " << group.frames.size() << "\n";
    for (const auto &[rb, kind] : group.frames) {
      const int points = 12 * rb;
      std::vector<int32_t> in = concentrated(kind, points, rng), out(2 * points);
      kt_model_idft(rb, in.data(), out.data(), nullptr);
      file << "F " << rb << " " << frames % 4 << " " << kind << "\n";
      for (int n = 0; n < points; n++)
        file << in[2 * n] << " " << in[2 * n + 1] << " " << out[2 * n] << " " << out[2 * n + 1] << "\n";
      frames++;
    }
  }
  file << "E\n";
  std::printf("idft compare: %d frames written to %s/cases.txt\n", frames, dir.c_str());
  return bool(file);
}

}  // namespace

int main(int argc, char **argv) {
  const bool generating = argc == 4 && !std::strcmp(argv[1], "generate");
  if (!generating && (argc != 3 || (std::strcmp(argv[1], "expected") && std::strcmp(argv[1], "design")))) {
    std::printf("usage: %s expected|design DIR, or %s generate DIR SEED\n", argv[0], argv[0]);
    return 2;
  }
  if (generating) return generate(argv[2], std::strtoull(argv[3], nullptr, 10)) ? 0 : 1;
  const std::string mode = argv[1], dir = argv[2];
  std::vector<frame_t> frames;
  std::string single;
  if (!read_cases(dir + "/cases.txt", frames, single)) return 1;

  int total = 0;
  for (size_t f = 0; f < frames.size(); f++) {
    frame_t &frame = frames[f];
    frame.model.assign(frame.in.size(), 0);
    kt_model_idft_info_t info;
    if (kt_model_idft(frame.rb_count, frame.in.data(), frame.model.data(), &info) != 0) {
      fail("frame " + std::to_string(f) + ": the C++ model refuses N_RB " + std::to_string(frame.rb_count));
      return 1;
    }
    if (info.range_errors) {
      fail("frame " + std::to_string(f) + ": " + std::to_string(info.range_errors) + " values outside their widths");
      return 1;
    }
    total += int(frame.in.size() / 2);
  }

  int frames_differing = 0, points_differing = 0;
  if (mode == "expected") {
    for (size_t f = 0; f < frames.size(); f++) {
      int differing = compare_frame(int(f), frames[f], frames[f].expected.data(), "Python model");
      frames_differing += differing > 0;
      points_differing += differing;
    }
    std::printf("idft compare: %zu frames, %d points, C++ model against the Python model: %d frames and %d points differ\n",
                frames.size(), total, frames_differing, points_differing);
    return frames_differing ? 1 : 0;
  }

  // The testbench writes every frame in order, then the single frame again after a reset.
  std::vector<int32_t> outputs, after_reset;
  if (!read_outputs(dir + "/output.txt", outputs) || !read_outputs(dir + "/output_reset.txt", after_reset)) return 1;
  if (outputs.size() != size_t(2 * total)) {
    fail(std::to_string(outputs.size() / 2) + " design output points for " + std::to_string(total) + " input points");
    return 1;
  }
  if (single.empty()) {
    fail("no group single in cases.txt");
    return 1;
  }
  const frame_t &reset_frame = frames[std::stoul(single)];
  if (after_reset.size() != reset_frame.in.size()) {
    fail(std::to_string(after_reset.size() / 2) + " design output points after the reset, expected " +
         std::to_string(reset_frame.in.size() / 2));
    return 1;
  }
  size_t position = 0;
  for (size_t f = 0; f < frames.size(); f++) {
    int differing = compare_frame(int(f), frames[f], outputs.data() + position, "design");
    frames_differing += differing > 0;
    points_differing += differing;
    position += frames[f].in.size();
  }
  int differing = compare_frame(int(frames.size()), reset_frame, after_reset.data(), "design after reset");
  frames_differing += differing > 0;
  points_differing += differing;
  std::printf("idft compare: %zu frames, %d points, C++ model against the design: %d frames and %d points differ\n",
              frames.size() + 1, total + int(reset_frame.in.size() / 2), frames_differing, points_differing);
  return frames_differing ? 1 : 0;
}
