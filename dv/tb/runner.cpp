// ============================================================================
// runner.cpp : forked test runner with known-failure list
// ============================================================================
#include "runner.h"

#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "tb.h"

// ============================================================================
// Configuration and registry
// ============================================================================
int build_config() {
#if defined(SMB_CFG_FULL)
    return CFG_FULL;
#else
    return CFG_REDUCED;
#endif
}

const char* build_config_name() { return build_config() == CFG_FULL ? "full" : "reduced"; }

static std::vector<TestEntry>& registry() {
    static std::vector<TestEntry> tests;
    return tests;
}

bool register_test(const char* name, int configs, TestFn fn, const char* file) {
    registry().push_back(TestEntry{name, configs, fn, file});
    return true;
}

const std::vector<TestEntry>& test_registry() { return registry(); }

// ============================================================================
// Test context
// ============================================================================
static std::string format_args(const char* fmt, va_list args) {
    char text[1024];
    std::vsnprintf(text, sizeof text, fmt, args);
    return text;
}

void TestCtx::record(const std::string& message) {
    if (failures_ == 0) first_message_ = message;
    ++failures_;
    std::printf("  check failed: %s\n", message.c_str());
    std::fflush(stdout);
}

bool TestCtx::check(bool cond, const char* fmt, ...) {
    if (cond) return true;
    va_list args;
    va_start(args, fmt);
    record(format_args(fmt, args));
    va_end(args);
    return false;
}

void TestCtx::fail(const char* fmt, ...) {
    va_list args;
    va_start(args, fmt);
    record(format_args(fmt, args));
    va_end(args);
}

void TestCtx::note(const char* fmt, ...) {
    va_list args;
    va_start(args, fmt);
    std::printf("  %s\n", format_args(fmt, args).c_str());
    va_end(args);
    std::fflush(stdout);
}

// ============================================================================
// Runner
// ============================================================================
namespace {

int default_jobs() {
    long cpus = sysconf(_SC_NPROCESSORS_ONLN);
    return cpus > 2 ? int(cpus / 2) : 1;
}

struct RunOptions {
    bool list = false;
    bool fork = true;
    bool verbose = false;
    uint64_t seed = 1;
    unsigned timeout_s = 900;
    int jobs = default_jobs();
    std::string trace;
    std::string known_file = "dv/tests/known_failures.txt";
    std::vector<std::string> names;
};

struct Result {
    bool pass = false;
    std::string message;
};

void usage(const char* program) {
    std::fprintf(stderr,
                 "usage: %s [--list] [--seed N] [--test NAME ...] [--trace FILE.fst]\n"
                 "          [--jobs N] [--timeout SECONDS] [--known FILE] [--no-fork] [--verbose]\n",
                 program);
}

bool parse(int argc, char** argv, RunOptions& opt) {
    for (int i = 1; i < argc; ++i) {
        std::string arg = argv[i];
        auto value = [&]() -> const char* {
            if (i + 1 >= argc) {
                std::fprintf(stderr, "%s needs a value\n", arg.c_str());
                std::exit(2);
            }
            return argv[++i];
        };
        if (arg == "--list") {
            opt.list = true;
        } else if (arg == "--seed") {
            opt.seed = std::strtoull(value(), nullptr, 0);
        } else if (arg == "--test") {
            opt.names.push_back(value());
            while (i + 1 < argc && argv[i + 1][0] != '-') opt.names.push_back(argv[++i]);
        } else if (arg == "--trace") {
            opt.trace = value();
        } else if (arg == "--jobs" || arg == "-j") {
            opt.jobs = std::max(1, std::atoi(value()));
        } else if (arg == "--timeout") {
            opt.timeout_s = unsigned(std::strtoul(value(), nullptr, 0));
        } else if (arg == "--known") {
            opt.known_file = value();
        } else if (arg == "--no-fork") {
            opt.fork = false;
        } else if (arg == "--verbose" || arg == "-v") {
            opt.verbose = true;
        } else if (arg == "--help" || arg == "-h") {
            usage(argv[0]);
            std::exit(0);
        } else {
            usage(argv[0]);
            return false;
        }
    }
    return true;
}

// one test name per line, '#' starts a comment, text after the name is a reason
std::set<std::string> read_known(const std::string& path) {
    std::set<std::string> known;
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line)) {
        size_t hash = line.find('#');
        if (hash != std::string::npos) line.resize(hash);
        std::istringstream words(line);
        std::string name;
        if (words >> name) known.insert(name);
    }
    return known;
}

std::string trace_name(const RunOptions& opt, const std::string& test, bool several) {
    if (opt.trace.empty() || !several) return opt.trace;
    std::string stem = opt.trace;
    std::string ext;
    size_t dot = stem.rfind('.');
    if (dot != std::string::npos) {
        ext = stem.substr(dot);
        stem.resize(dot);
    }
    return stem + "_" + test + ext;
}

// Runs the body in this process and returns its verdict.
Result run_body(const TestEntry& test, const RunOptions& opt, bool several) {
    Result r;
    TestCtx ctx;
    ctx.seed = opt.seed;
    ctx.name = test.name;
    try {
        TbOptions tb_options;
        tb_options.seed = opt.seed;
        tb_options.trace = !opt.trace.empty();
        tb_options.trace_file = trace_name(opt, test.name, several);
        Tb tb(tb_options);
        test.fn(tb, ctx);
        for (const std::string& e : tb.errors()) std::printf("  harness: %s\n", e.c_str());
        if (ctx.failures() == 0 && !tb.errors().empty()) {
            r.message = "harness: " + tb.errors().front();
            return r;
        }
    } catch (const std::exception& e) {
        r.message = std::string("exception: ") + e.what();
        return r;
    }
    if (ctx.failures() > 0) {
        r.message = ctx.first_message();
        if (ctx.failures() > 1) r.message += " (" + std::to_string(ctx.failures()) + " failed checks)";
        return r;
    }
    r.pass = true;
    return r;
}

std::string read_all(int fd) {
    std::string text;
    char buffer[4096];
    lseek(fd, 0, SEEK_SET);
    ssize_t got;
    while ((got = read(fd, buffer, sizeof buffer)) > 0) text.append(buffer, size_t(got));
    return text;
}

std::string first_error_line(const std::string& log) {
    std::istringstream in(log);
    std::string line;
    while (std::getline(in, line))
        if (line.find("%Error") != std::string::npos || line.find("Assertion") != std::string::npos ||
            line.find("%Fatal") != std::string::npos)
            return line;
    return "";
}

struct Child {
    pid_t pid;
    size_t index;
    int result_fd;
    int log_fd;
};

Child launch(const TestEntry& test, size_t index, const RunOptions& opt, bool several) {
    int result_pipe[2];
    if (pipe(result_pipe) != 0) {
        std::perror("pipe");
        std::exit(2);
    }
    char log_path[] = "/tmp/smb_tb_logXXXXXX";
    int log_fd = mkstemp(log_path);
    if (log_fd < 0) {
        std::perror("mkstemp");
        std::exit(2);
    }
    unlink(log_path);

    std::fflush(stdout);
    std::fflush(stderr);
    pid_t pid = fork();
    if (pid == 0) {
        close(result_pipe[0]);
        dup2(log_fd, 1);
        dup2(log_fd, 2);
        alarm(opt.timeout_s);
        Result r = run_body(test, opt, several);
        std::fflush(stdout);
        std::fflush(stderr);
        std::string record = (r.pass ? "P" : "F") + r.message;
        if (write(result_pipe[1], record.data(), record.size()) < 0) _exit(3);
        close(result_pipe[1]);
        _exit(0);
    }
    close(result_pipe[1]);
    return Child{pid, index, result_pipe[0], log_fd};
}

Result collect(const Child& child, int status, const RunOptions& opt, std::string& log) {
    std::string record;
    char buffer[4096];
    ssize_t got;
    while ((got = read(child.result_fd, buffer, sizeof buffer)) > 0) record.append(buffer, size_t(got));
    close(child.result_fd);
    log = read_all(child.log_fd);
    close(child.log_fd);

    Result r;
    if (WIFEXITED(status) && WEXITSTATUS(status) == 0 && !record.empty()) {
        r.pass = record[0] == 'P';
        r.message = record.substr(1);
        return r;
    }
    std::string cause;
    if (WIFSIGNALED(status)) {
        int sig = WTERMSIG(status);
        cause = sig == SIGALRM ? "timeout after " + std::to_string(opt.timeout_s) + " s"
                               : std::string("killed by signal ") + strsignal(sig);
    } else {
        cause = "exited with status " + std::to_string(WEXITSTATUS(status));
    }
    std::string detail = first_error_line(log);
    r.message = detail.empty() ? cause : cause + ": " + detail;
    return r;
}

void print_log(const std::string& log) {
    std::istringstream in(log);
    std::string line;
    while (std::getline(in, line)) std::printf("  | %s\n", line.c_str());
}

}  // namespace

int run_tests(int argc, char** argv) {
    RunOptions opt;
    if (!parse(argc, argv, opt)) return 2;

    // selection
    std::vector<const TestEntry*> selected;
    std::set<std::string> seen;
    for (const TestEntry& t : test_registry()) {
        if (!seen.insert(t.name).second) {
            std::fprintf(stderr, "duplicate test name %s\n", t.name.c_str());
            return 2;
        }
    }
    int unknown = 0;
    if (opt.names.empty()) {
        for (const TestEntry& t : test_registry())
            if (t.configs & build_config()) selected.push_back(&t);
    } else {
        for (const std::string& name : opt.names) {
            const TestEntry* found = nullptr;
            for (const TestEntry& t : test_registry())
                if (t.name == name) found = &t;
            if (!found) {
                std::printf("FAIL %s: no such test\n", name.c_str());
                ++unknown;
            } else if (!(found->configs & build_config())) {
                std::printf("SKIP %s: not run in the %s configuration\n", name.c_str(), build_config_name());
            } else {
                selected.push_back(found);
            }
        }
    }

    if (opt.list) {
        for (const TestEntry* t : selected) std::printf("%s\n", t->name.c_str());
        return 0;
    }

    std::set<std::string> known = read_known(opt.known_file);
    bool several = selected.size() > 1;
    int passed = 0, failed = unknown, known_failed = 0;

    auto report = [&](const TestEntry& t, const Result& r, const std::string& log) {
        if (opt.verbose) print_log(log);
        if (r.pass) {
            std::printf("PASS %s\n", t.name.c_str());
            ++passed;
        } else if (known.count(t.name)) {
            std::printf("XFAIL %s: %s\n", t.name.c_str(), r.message.c_str());
            ++known_failed;
        } else {
            if (!opt.verbose) print_log(log);
            std::printf("FAIL %s: %s\n", t.name.c_str(), r.message.c_str());
            ++failed;
        }
        std::fflush(stdout);
    };

    if (!opt.fork) {
        for (const TestEntry* t : selected) {
            Result r = run_body(*t, opt, several);
            report(*t, r, "");
        }
    } else {
        std::map<pid_t, Child> running;
        size_t next = 0;
        while (next < selected.size() || !running.empty()) {
            while (next < selected.size() && int(running.size()) < opt.jobs) {
                Child c = launch(*selected[next], next, opt, several);
                running[c.pid] = c;
                ++next;
            }
            int status = 0;
            pid_t pid = waitpid(-1, &status, 0);
            if (pid < 0) break;
            auto it = running.find(pid);
            if (it == running.end()) continue;
            std::string log;
            Result r = collect(it->second, status, opt, log);
            report(*selected[it->second.index], r, log);
            running.erase(it);
        }
    }

    if (known_failed > 0) std::printf("%d known failures\n", known_failed);
    std::printf("%d passed, %d failed\n", passed, failed);
    std::fflush(stdout);
    return failed > 0 ? 1 : 0;
}
