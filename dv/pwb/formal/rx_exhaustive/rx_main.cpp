// Exhaustive run of the receive generator and its square root

#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vrx_probe.h"
#include "verilated.h"

namespace {

// Legal ranges: every row and every offset magnitude that a job can give
constexpr int64_t LAST_ROW = 8191;
constexpr int64_t LAST_OFFSET = 8192;
constexpr int64_t ROWS = LAST_ROW + 1;
constexpr int64_t OFFSETS = LAST_OFFSET + 1;

// Register widths of rtl/ill_pwb_defs.vh
constexpr int RESIDUAL_W = 19;
constexpr int TEST_W = 22;
constexpr int STEPS = 9;

// Radicand 64 n^2 + d16^2
int64_t radicand(int64_t row, int64_t offset) {
    return 64 * row * row + offset * offset;
}

// Floor square root, corrected from the double estimate
int64_t floor_sqrt(int64_t value) {
    int64_t root = static_cast<int64_t>(std::sqrt(static_cast<double>(value)));
    while (root * root > value) {
        root--;
    }
    while ((root + 1) * (root + 1) <= value) {
        root++;
    }
    return root;
}

// Round half up of sqrt(N), from (2 r - 1)^2 <= 4 N < (2 r + 1)^2
int64_t rounded_root(int64_t value) {
    return (floor_sqrt(4 * value) + 1) / 2;
}

// Round half up of 4 sqrt(N), from (2 m - 1)^2 <= 64 N < (2 m + 1)^2
int64_t rounded_root_64(int64_t value) {
    return (floor_sqrt(64 * value) + 1) / 2;
}

// Sign-extend the low bits of a register
int64_t signed_bits(uint64_t value, int width) {
    const uint64_t mask = (uint64_t{1} << width) - 1;
    const uint64_t sign = uint64_t{1} << (width - 1);
    value &= mask;
    return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

// Whether a value fits a signed field of this width
bool fits_signed(int64_t value, int width) {
    const int64_t limit = int64_t{1} << (width - 1);
    return value >= -limit && value < limit;
}

// Mismatch count with the first few printed
struct Verdict {
    int64_t mismatches = 0;

    void report(const char* what, int64_t row, int64_t offset, int64_t expected, int64_t got) {
        mismatches++;
        if (mismatches <= 10) {
            std::printf("MISMATCH %s: offset %lld, row %lld, expected %lld, got %lld\n", what,
                        static_cast<long long>(offset), static_cast<long long>(row),
                        static_cast<long long>(expected), static_cast<long long>(got));
        }
    }
};

using Clock = std::chrono::steady_clock;

constexpr int64_t POINTS = ROWS * OFFSETS;
constexpr int64_t PROGRESS_EVERY = 1024;
constexpr int64_t BUBBLE_ROWS = 97;
constexpr int64_t STALL_ROWS = 2 * BUBBLE_ROWS;
constexpr int TESTS_WORDS = (STEPS * TEST_W + 31) / 32;
constexpr int IN_FLIGHT = 64;
constexpr int RESET_CYCLES = 4;
constexpr int FLUSH_CYCLES = 4;

double seconds_since(Clock::time_point start) {
    return std::chrono::duration<double>(Clock::now() - start).count();
}

// A generator state named by its row and offset, with its exact values
struct Point {
    bool known = false;
    int64_t row = 0;
    int64_t offset = 0;
    int64_t root = 0;
    int64_t residual = 0;
    int64_t rx64 = 0;
};

Point exact_point(int64_t row, int64_t offset) {
    const int64_t value = radicand(row, offset);
    const int64_t root = rounded_root(value);
    return Point{true, row, offset, root, value - root * root, rounded_root_64(value)};
}

bool same(const Point& left, const Point& right) {
    return left.known == right.known && left.row == right.row && left.offset == right.offset;
}

// Generator controls of one cycle
struct Drive {
    bool advance = true;
    bool enable = false;
    bool init = false;
    int64_t row = 0;
    Point load;
};

// What one generator shows after an edge
struct Shown {
    uint32_t rx;
    uint32_t root;
    uint32_t residual;
    const VlWide<TESTS_WORDS>* tests;
};

// Expected state, shadow and output of one generator, checked every cycle
class Generator {
  public:
    Generator(const char* name, Verdict& verdict) : name(name), verdict(verdict) {}

    // Follow the edge: rx from the state before it, then the step or start
    void expect(const Drive& drive) {
        if (drive.advance && !same(state, output)) {
            output = state;
            output_fresh = state.known;
        }
        if (drive.enable && drive.init) {
            state = shadow;
            states += state.known ? 1 : 0;
        } else if (drive.enable && state.known) {
            state = exact_point(state.row + 1, state.offset);
            states++;
        }
        shadow = drive.load;
    }

    void check(const Shown& shown) {
        if (state.known) {
            check_state(shown);
        }
        if (!output.known) {
            return;
        }
        if (shown.rx != output.rx64) {
            report("rx64", output, output.rx64, shown.rx);
        }
        if (output_fresh) {
            rx_values++;
            output_fresh = false;
        }
    }

    // The shadow loaded at the last edge, if any
    const Point& loaded() const { return shadow; }

    bool complete() const { return states == POINTS && rx_values == POINTS; }

    void summary() const {
        std::printf("rx: %s generator, %lld states and %lld rx values checked of %lld\n", name,
                    static_cast<long long>(states), static_cast<long long>(rx_values),
                    static_cast<long long>(POINTS));
    }

  private:
    const char* name;
    Verdict& verdict;
    Point state;
    Point shadow;
    Point output;
    bool output_fresh = false;
    int64_t states = 0;
    int64_t rx_values = 0;

    void report(const char* what, const Point& point, int64_t expected, int64_t got) {
        char label[48];
        std::snprintf(label, sizeof label, "%s generator %s", name, what);
        verdict.report(label, point.row, point.offset, expected, got);
    }

    // Root, residual and the nine step tests towards the next row
    void check_state(const Shown& shown) {
        if (shown.root != state.root) {
            report("root", state, state.root, shown.root);
        }
        const int64_t residual = signed_bits(shown.residual, RESIDUAL_W);
        if (!fits_signed(state.residual, RESIDUAL_W) || residual != state.residual) {
            report("residual", state, state.residual, residual);
        }
        for (int test = 0; test < STEPS; test++) {
            const int64_t exact = state.residual + 64 * (2 * state.row + 1) -
                                  (2 * test + 1) * state.root - test * (test + 1) - 1;
            const int64_t got = signed_bits(test_bits(*shown.tests, test), TEST_W);
            if (!fits_signed(exact, TEST_W) || got != exact) {
                report("step test", state, exact, got);
            }
        }
    }

    // Two words of the packed tests hold any one of them
    static uint64_t test_bits(const VlWide<TESTS_WORDS>& tests, int test) {
        const int low = test * TEST_W;
        const int word = low / 32;
        uint64_t pair = tests[word];
        if (word + 1 < TESTS_WORDS) {
            pair |= static_cast<uint64_t>(tests[word + 1]) << 32;
        }
        return pair >> (low % 32);
    }
};

// Every offset loaded at row 0 and stepped to the last row, with a bubble
// before some rows and a stall before every second of those
class StepSweep {
  public:
    bool done() const { return offset > LAST_OFFSET; }

    Drive next(Clock::time_point start) {
        Drive drive;
        if (done()) {
            return drive;
        }
        if (row < 0) {
            drive.load = exact_point(0, offset);
            row = 0;
        } else if (row > 0 && row % BUBBLE_ROWS == 0 && !held) {
            drive.advance = (row % STALL_ROWS) != 0;
            held = true;
        } else {
            drive.enable = true;
            drive.init = (row == 0);
            drive.row = row;
            held = false;
            row++;
            if (row > LAST_ROW) {
                if ((offset + 1) % PROGRESS_EVERY == 0) {
                    std::printf("rx: steps of offsets 0 to %lld done, %.1f s\n",
                                static_cast<long long>(offset), seconds_since(start));
                }
                offset++;
                row = -1;
            }
        }
        return drive;
    }

  private:
    int64_t offset = 0;
    int64_t row = -1;
    bool held = false;
};

// Every radicand of a pass start, with one idle cycle after each row
class StartSweep {
  public:
    bool done() const { return row > LAST_ROW; }

    Point next(Clock::time_point start) {
        if (done()) {
            return Point{};
        }
        if (offset > LAST_OFFSET) {
            if ((row + 1) % PROGRESS_EVERY == 0) {
                std::printf("rx: pass starts of rows 0 to %lld sent, %.1f s\n",
                            static_cast<long long>(row), seconds_since(start));
            }
            row++;
            offset = 0;
            return Point{};
        }
        return exact_point(row, offset++);
    }

  private:
    int64_t row = 0;
    int64_t offset = 0;
};

// Radicands in flight through the square root, checked as they leave
class Root {
  public:
    explicit Root(Verdict& verdict) : verdict(verdict) {}

    void send(Vrx_probe& top, const Point& point) {
        top.radicand_valid = point.known;
        top.radicand = point.known ? static_cast<uint64_t>(radicand(point.row, point.offset)) : 0;
        top.radicand_tag = static_cast<uint32_t>(tail & 0xff);
        if (!point.known) {
            return;
        }
        if (tail - head == IN_FLIGHT) {
            verdict.report("square root backlog", point.row, point.offset, IN_FLIGHT - 1, IN_FLIGHT);
            head++;
        }
        pending[tail % IN_FLIGHT] = Sent{point, cycle, static_cast<uint32_t>(tail & 0xff)};
        tail++;
    }

    // The result shown after an edge, which loads the start generator's shadow at the next one
    Point receive(const Vrx_probe& top) {
        cycle++;
        if (!top.root_valid) {
            return Point{};
        }
        if (head == tail) {
            verdict.report("square root result with nothing in flight", -1, -1, 0, 1);
            return Point{};
        }
        const Sent& sent = pending[head % IN_FLIGHT];
        head++;
        results++;
        const Point& point = sent.point;
        const int64_t delay = static_cast<int64_t>(cycle - sent.cycle);
        if (latency < 0) {
            latency = delay;
        }
        if (delay != latency) {
            verdict.report("square root latency", point.row, point.offset, latency, delay);
        }
        if (top.root_tag != sent.tag) {
            verdict.report("square root tag", point.row, point.offset, sent.tag, top.root_tag);
        }
        if (top.root_value != point.root) {
            verdict.report("square root", point.row, point.offset, point.root, top.root_value);
        }
        const int64_t residual = signed_bits(top.root_residual, RESIDUAL_W);
        if (!fits_signed(point.residual, RESIDUAL_W) || residual != point.residual) {
            verdict.report("square root residual", point.row, point.offset, point.residual, residual);
        }
        return point;
    }

    bool idle() const { return head == tail; }

    bool complete() const { return results == POINTS && idle(); }

    void summary() const {
        std::printf("rx: square root, %lld results checked of %lld, latency %lld cycles\n",
                    static_cast<long long>(results), static_cast<long long>(POINTS),
                    static_cast<long long>(latency));
    }

  private:
    struct Sent {
        Point point;
        uint64_t cycle;
        uint32_t tag;
    };

    Verdict& verdict;
    Sent pending[IN_FLIGHT];
    uint64_t head = 0;
    uint64_t tail = 0;
    uint64_t cycle = 0;
    int64_t latency = -1;
    int64_t results = 0;
};

class Bench {
  public:
    explicit Bench(VerilatedContext* context)
        : top(new Vrx_probe{context}),
          stepped("stepped", verdict),
          started("started", verdict),
          root(verdict) {}

    void run() {
        const auto start = Clock::now();
        top->aclk = 0;
        top->aresetn = 0;
        top->eval();
        for (int count = 0; count < RESET_CYCLES; count++) {
            tick();
        }
        top->aresetn = 1;

        Point arriving;
        int flush = FLUSH_CYCLES;
        while (flush > 0) {
            const Drive step = steps.next(start);
            drive_step(step);
            stepped.expect(step);

            // Start from the shadow that the last result loaded
            Drive begin;
            begin.load = arriving;
            if (started.loaded().known) {
                begin.enable = true;
                begin.init = true;
                begin.row = started.loaded().row;
            }
            top->start_advance = begin.advance;
            top->start_enable = begin.enable;
            top->start_init = begin.init;
            top->start_row = static_cast<uint32_t>(begin.row);
            started.expect(begin);
            root.send(*top, starts.next(start));

            tick();
            arriving = root.receive(*top);
            stepped.check(Shown{top->step_rx, top->step_root, top->step_residual, &top->step_tests});
            started.check(
                Shown{top->start_rx, top->start_root, top->start_residual, &top->start_tests});
            if (steps.done() && starts.done() && root.idle() && !arriving.known) {
                flush--;
            }
        }
        std::printf("rx: %.1f s of simulation\n", seconds_since(start));
    }

    int finish() {
        stepped.summary();
        started.summary();
        root.summary();
        const bool complete = stepped.complete() && started.complete() && root.complete();
        const bool pass = complete && verdict.mismatches == 0;
        std::printf("rx: %s, rows 0 to %lld and |d16| = 0 to %lld (%lld points), %s, %lld mismatches\n",
                    pass ? "PASS" : "FAIL", static_cast<long long>(LAST_ROW),
                    static_cast<long long>(LAST_OFFSET), static_cast<long long>(POINTS),
                    complete ? "every point checked" : "INCOMPLETE",
                    static_cast<long long>(verdict.mismatches));
        top->final();
        return pass ? 0 : 1;
    }

  private:
    std::unique_ptr<Vrx_probe> top;
    Verdict verdict;
    Generator stepped;
    Generator started;
    Root root;
    StepSweep steps;
    StartSweep starts;

    void tick() {
        top->aclk = 1;
        top->eval();
        top->aclk = 0;
        top->eval();
    }

    void drive_step(const Drive& drive) {
        top->step_advance = drive.advance;
        top->step_enable = drive.enable;
        top->step_init = drive.init;
        top->step_row = static_cast<uint32_t>(drive.row);
        top->step_load_valid = drive.load.known;
        top->step_load_root = static_cast<uint32_t>(drive.load.root);
        top->step_load_residual =
            static_cast<uint32_t>(drive.load.residual) & ((uint32_t{1} << RESIDUAL_W) - 1);
    }
};

}  // namespace

int main(int argc, char** argv) {
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    std::printf("rx: rows 0 to %lld, |d16| = 0 to %lld\n", static_cast<long long>(LAST_ROW),
                static_cast<long long>(LAST_OFFSET));
    Bench bench(context.get());
    bench.run();
    return bench.finish();
}
