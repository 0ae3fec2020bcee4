#include <algorithm>
#include <cstdio>
#include <vector>

#include "../layernorm/smn_norm_ties.h"
#include "smn_cases.h"

namespace smn {
namespace {

struct TieJob {
  QueuedJob job;
  TieStep tie;
  unsigned seq = 0;
  std::vector<int8_t> x;
  std::vector<int8_t> gamma;
  std::vector<int8_t> beta;
  uint64_t y_mem = 0;
};

TieJob tie_job(Env& env, Images& images, uint32_t tag, const TieStep& tie, unsigned seq, bool in_place) {
  TieJob out;
  out.tie = tie;
  out.seq = seq;
  for (unsigned row = 0; row < seq; ++row) {
    std::vector<int8_t> x = tie_row(env.random(), tie);
    out.x.insert(out.x.end(), x.begin(), x.end());
  }
  out.gamma = tie_gamma(env.random(), tie);
  out.beta = tie_beta(env.random(), tie.hidden);
  unsigned hidden = tie.hidden;
  uint64_t x_mem = images.inputs.take(out.x.size());
  uint64_t norm_mem = images.inputs.take(2ull * hidden);
  env.poke(x_mem, out.x.data(), out.x.size());
  env.poke(norm_mem, out.gamma.data(), hidden);
  env.poke(norm_mem + hidden, out.beta.data(), hidden);
  out.y_mem = images.outputs.take(out.x.size());

  SpadPlanner planner(env.build);
  uint32_t src = planner.take(SpadPlanner::tensor_bytes(seq, hidden, hidden));
  uint32_t dst = in_place ? src : planner.take(SpadPlanner::tensor_bytes(seq, hidden, hidden), {src});
  env.report().check(planner.ok(), "layer-norm job 0x%x does not fit the build", tag);
  uint32_t gamma = kParamFree + 32 * env.random().below(64);
  uint32_t beta = kParamFree + 0x2000 + 32 * env.random().below(64);
  std::vector<Instr> program = {instr_load(x_mem, src, hidden, seq, hidden, hidden),
                                instr_load_param(norm_mem, gamma, hidden),
                                instr_load_param(norm_mem + hidden, beta, hidden),
                                instr_layernorm({src, dst, gamma, beta, hidden, hidden, tie.shift, 0}),
                                instr_store(out.y_mem, dst, hidden, seq, hidden, hidden),
                                instr_end()};
  LayerShape shape{seq, hidden, 1, 32};
  out.job = queue_program(env, images, tag, shape, program, std::vector<bool>(seq, true));
  return out;
}

// Layer-norm rows whose products fall exactly half way after the shift,
// over H of 64 to 1,024. Each output is checked against the model and the
// direct computation, and the negative ties are counted by lane position.
void layernorm_ties(Env& env) {
  constexpr unsigned kPositions = 32;
  start(env);
  Images images;
  std::vector<TieJob> jobs;
  const TieStep steps[] = {{64, 0, 32}, {128, 1, 35}, {256, 0, 36}, {512, 2, 34}, {1024, 0, 39}, {1024, 1, 33}};
  uint32_t tag = 0x3a000;
  for (const TieStep& tie : steps) {
    unsigned seq = tie.hidden >= 512 ? 8 + env.random().below(8) : 16 + env.random().below(32);
    jobs.push_back(tie_job(env, images, tag++, tie, seq, env.random().chance(50)));
  }
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "layer-norm job status");
  finish(env);

  unsigned ties = 0;
  std::vector<unsigned> by_position(kPositions, 0);
  for (const TieJob& job : jobs) {
    unsigned hidden = job.tie.hidden;
    unsigned job_ties = 0;
    unsigned wrong = 0;
    for (unsigned i = 0; i < job.seq; ++i) {
      std::vector<int8_t> row(job.x.begin() + static_cast<size_t>(i) * hidden,
                              job.x.begin() + static_cast<size_t>(i + 1) * hidden);
      std::vector<int8_t> want = layernorm_row(row, job.gamma, job.beta, job.tie.shift);
      for (unsigned k = 0; k < hidden; ++k) {
        if (static_cast<int8_t>(env.mem.memory.read8(job.y_mem + static_cast<uint64_t>(i) * hidden + k)) != want[k]) {
          ++wrong;
        }
      }
      for (unsigned k : negative_ties(row, job.gamma, job.beta, job.tie.shift)) {
        ++job_ties;
        ++by_position[k % kPositions];
      }
    }
    std::printf("job 0x%x: L %u, H %u, e %u, shift %u, %u negative ties\n", job.job.tag, job.seq, hidden,
                job.tie.spread, job.tie.shift, job_ties);
    env.report().check(wrong == 0, "job 0x%x: %u normalized elements differ from the direct computation", job.job.tag,
                       wrong);
    ties += job_ties;
  }
  unsigned missed = static_cast<unsigned>(std::count(by_position.begin(), by_position.end(), 0u));
  std::printf("%u negative ties, %u of %u element positions modulo %u without one\n", ties, missed, kPositions,
              kPositions);
  env.report().check(ties > 0, "no negative tie was reached");
  env.report().check(missed == 0, "%u element positions modulo %u reached no negative tie", missed, kPositions);
}

CaseEntry layernorm_ties_entry("layernorm_ties", layernorm_ties);

}  // namespace
}  // namespace smn
