#include <sys/stat.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "bench.h"
#include "cases.h"
#include "hsr_model.h"
#include "inject.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#if defined(HSR_STANDIN)
#define HSR_STANDIN_ENC
#define HSR_STANDIN_DEC
#endif
#include "standin.h"
#ifndef HSR_STANDIN_ENC
#include "Vhsr_enc.h"
#endif
#ifndef HSR_STANDIN_DEC
#include "Vhsr_dec.h"
#endif

#ifndef HSR_NUM_SLICES
#error "HSR_NUM_SLICES, HSR_PIXELS_PER_BEAT and HSR_MAX_SLICE_WIDTH give the build"
#endif

namespace {

constexpr hsr::Build kBuild{HSR_NUM_SLICES, HSR_PIXELS_PER_BEAT, HSR_MAX_SLICE_WIDTH};
constexpr int kKnownStatus = 3;  // exit status of RESULT KNOWN

struct Arguments {
  std::string suite = "test", test, workdir = ".";
  bool list = false, trace = false;
  bool stop_at_error = false;  // end at the first error, for mutant runs
  int first_frame = 0;  // triage: drop the frames before this one
  int link_offset = -1;
  long case_seed = -1;  // replaces the test's own seed, image seeds move by the same amount
  tb::StandInFaults faults;
};

Arguments parse(int argc, char** argv) {
  Arguments arguments;
  for (int i = 1; i < argc; ++i) {
    const std::string word = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        fprintf(stderr, "%s needs a value\n", word.c_str());
        exit(2);
      }
      return argv[++i];
    };
    if (word == "--suite") arguments.suite = value();
    else if (word == "--test") arguments.test = value();
    else if (word == "--workdir") arguments.workdir = value();
    else if (word == "--list") arguments.list = true;
    else if (word == "--trace") arguments.trace = true;
    else if (word == "--stop-at-error") arguments.stop_at_error = true;
    else if (word == "--first-frame") arguments.first_frame = std::stoi(value());
    else if (word == "--link-offset") arguments.link_offset = std::stoi(value());
    else if (word == "--seed") arguments.case_seed = std::stol(value());
    else if (word == "--inject-chunk") arguments.faults.chunk_beat = std::stol(value());
    else if (word == "--inject-pixel") arguments.faults.pixel_beat = std::stol(value());
    else if (word == "--inject-input-stall") arguments.faults.input_stall = std::stol(value());
    else if (word == "--inject-pixel-gap") arguments.faults.pixel_gap = std::stol(value());
    else if (word == "--inject-chunk-short") arguments.faults.chunk_short = std::stol(value());
    else if (word[0] == '+') continue;  // plusargs go to Verilator
    else {
      fprintf(stderr, "unknown argument %s\n", word.c_str());
      exit(2);
    }
  }
  return arguments;
}

void describe(const tb::TestCase& test) {
  printf("TEST %s: %s\n", test.name.c_str(), test.purpose.c_str());
  for (size_t f = 0; f < test.configs.size(); ++f) {
    const hsr::Config& c = test.configs[f];
    printf("frame %zu: %s %d-bit, bpp_x16 %d, %d x %d slices, slice height %d, frame height %d, pq %d bp %d ich %d "
           "crc %d, image %s seed %u%s%s\n",
           f, c.ycbcr ? "YCbCr" : "RGB", c.bit_depth, c.bpp_x16, c.slices, c.slice_width, c.slice_height,
           c.frame_height, c.pq_en, c.bp_en, c.ich_en, c.crc_en, test.images[f].kind.c_str(), test.images[f].seed,
           test.backpressure ? ", backpressure" : "",
           test.timing == tb::LineTiming::kProduct      ? ", product line timing"
           : test.timing == tb::LineTiming::kEngineRate ? ", input at the engine rate"
                                                        : ", zero blanking");
    if (test.draw.on)
      printf("frame %zu drawn from seed %u%s: %s\n", f, test.seed,
             c.refusal(kBuild) ? ", refused by the build" : "", tb::describe_tables(c).c_str());
  }
}

}  // namespace

int main(int argc, char** argv) {
  const Arguments arguments = parse(argc, argv);
  std::vector<tb::TestCase> tests;
  try {
    tests = tb::suite(arguments.suite, kBuild, tb::kTwoClocks);
  } catch (const std::exception& caught) {
    fprintf(stderr, "%s\n", caught.what());
    return 2;
  }

  if (arguments.list) {
    for (const tb::TestCase& test : tests)
      if (test.known_failure == tb::Check::kNone) printf("%s\n", test.name.c_str());
      else printf("%s known:%s\n", test.name.c_str(), tb::check_name(test.known_failure));
    return 0;
  }

  tb::TestCase* chosen = nullptr;
  for (tb::TestCase& test : tests)
    if (test.name == arguments.test) chosen = &test;
  if (!chosen) {
    fprintf(stderr, "no test '%s' in suite %s\n", arguments.test.c_str(), arguments.suite.c_str());
    return 2;
  }
  if (arguments.link_offset >= 0) chosen->link_offset = arguments.link_offset;
  if (arguments.case_seed >= 0) {
    const uint32_t shift = uint32_t(arguments.case_seed) - chosen->seed;
    chosen->seed = uint32_t(arguments.case_seed);
    for (tb::ImageSpec& image : chosen->images) image.seed += shift;
    if (chosen->draw.on) tb::draw_test(*chosen, kBuild);
  }
  if (arguments.first_frame > 0) {
    if (arguments.first_frame >= int(chosen->configs.size())) {
      fprintf(stderr, "test %s has only %zu frames\n", chosen->name.c_str(), chosen->configs.size());
      return 2;
    }
    chosen->configs.erase(chosen->configs.begin(), chosen->configs.begin() + arguments.first_frame);
    chosen->images.erase(chosen->images.begin(), chosen->images.begin() + arguments.first_frame);
  }
  mkdir(arguments.workdir.c_str(), 0755);
  describe(*chosen);
  fflush(stdout);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
#if VM_COVERAGE
  // Instances stay apart in the data, so that a module used by both blocks is counted for each.
  context->coveragep()->forcePerInstance(true);
#endif

  bool pass = false, waived = false;
  std::string first_error;
  try {
#ifdef HSR_STANDIN_ENC
    tb::StandInEncoder<HSR_PIXELS_PER_BEAT> enc(kBuild, arguments.faults);
#else
    auto enc_model = std::make_unique<Vhsr_enc>(context.get(), "enc");
    Vhsr_enc& enc = *enc_model;
#endif
#ifdef HSR_STANDIN_DEC
    tb::StandInDecoder<HSR_PIXELS_PER_BEAT> dec(kBuild, arguments.faults);
#else
    auto dec_model = std::make_unique<Vhsr_dec>(context.get(), "dec");
    Vhsr_dec& dec = *dec_model;
#endif
    if (!chosen->stream.empty()) {
      tb::StreamBench<std::remove_reference_t<decltype(enc)>, std::remove_reference_t<decltype(dec)>> bench(
          enc, dec, kBuild, *chosen, context.get());
      if (arguments.stop_at_error) bench.stop_at_first_error();
      pass = bench.run();
      waived = bench.only_waived();
      if (!bench.errors().empty()) first_error = bench.errors().front();
      if (!bench.first_data_error().empty() && bench.first_data_error() != first_error)
        first_error += "; first data difference: " + bench.first_data_error();
    } else {
      tb::Bench<std::remove_reference_t<decltype(enc)>, std::remove_reference_t<decltype(dec)>> bench(
          enc, dec, kBuild, *chosen, arguments.workdir, context.get());
      if (arguments.trace) bench.trace();
      if (arguments.stop_at_error) bench.stop_at_first_error();
#ifdef HSR_STANDIN_ENC
      bench.skip_link_bound();
      bench.skip_flush_bound();
#endif
      pass = bench.run();
      waived = bench.only_waived();
      if (!bench.errors().empty()) first_error = bench.errors().front();
      if (!bench.first_data_error().empty() && bench.first_data_error() != first_error)
        first_error += "; first data difference: " + bench.first_data_error();
    }
#ifndef HSR_STANDIN_ENC
    enc_model->final();
#endif
#ifndef HSR_STANDIN_DEC
    dec_model->final();
#endif
#if VM_COVERAGE
    // The counters belong to the models, so the data is written before they are destroyed.
    context->coveragep()->write((arguments.workdir + "/coverage.dat").c_str());
#endif
  } catch (const std::exception& caught) {
    pass = false;
    waived = false;
    first_error = std::string("exception: ") + caught.what();
  }

  // RESULT
  // KNOWN only when every error is of the check that the test's mark waives.
  if (pass) {
    printf("RESULT PASS %s\n", chosen->name.c_str());
    return 0;
  }
  if (waived) {
    printf("RESULT KNOWN %s %s: %s\n", tb::check_name(chosen->known_failure), chosen->name.c_str(),
           first_error.c_str());
    return kKnownStatus;
  }
  printf("RESULT FAIL %s: %s\n", chosen->name.c_str(), first_error.c_str());
  return 1;
}
