#!/usr/bin/env python3
"""Object cache for Verilator builds, called by the generated makefiles as OBJCACHE."""
import hashlib
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..'))
CACHE = os.environ.get('SCV_OBJ_CACHE') or os.path.join(ROOT, 'build', 'objcache')

# A profile changes the object without changing the source, so such compiles
# always run. Precompiled headers and links are not cached either.
UNCACHED = ('-fprofile-generate', '-fprofile-use', '-x', '-E', '-S')


def compile_job(args):
    """Source and object of a plain one-file compile, or None."""
    if '-c' not in args or any(arg.startswith(UNCACHED) for arg in args):
        return None
    sources = [arg for arg in args if arg.endswith(('.cpp', '.cc', '.c')) and not arg.startswith('-')]
    if len(sources) != 1:
        return None
    if '-o' in args:
        target = args[args.index('-o') + 1]
    else:
        target = os.path.splitext(os.path.basename(sources[0]))[0] + '.o'
    return sources[0], target


def preprocess_command(compiler, args):
    """The same compile as a preprocessor run to stdout, without dependency output."""
    out = [compiler]
    skip = False
    for index, arg in enumerate(args):
        if skip:
            skip = False
            continue
        if arg in ('-o', '-MF', '-MT', '-MQ'):
            skip = True
            continue
        if arg in ('-MMD', '-MD', '-MP'):
            continue
        if arg == '-c':
            out.append('-E')
            continue
        # Verilator includes its precompiled header by a name that exists
        # only as a .gch file, so the preprocessor reads the header itself
        if index > 0 and args[index - 1] == '-include' and not os.path.exists(arg) \
                and os.path.exists(arg + '.gch'):
            arg = os.path.splitext(arg)[0]
        out.append(arg)
    return out


def compiler_identity(compiler):
    path = shutil.which(compiler)
    if path is None:
        return None
    real = os.path.realpath(path)
    stat = os.stat(real)
    return f'{real} {stat.st_size} {stat.st_mtime_ns}'


def store(source, destination):
    temporary = f'{destination}.{os.getpid()}.tmp'
    shutil.copyfile(source, temporary)
    os.replace(temporary, destination)


def main(argv):
    compiler, args = argv[0], argv[1:]
    job = compile_job(args)
    identity = compiler_identity(compiler)
    if job is None or identity is None:
        return subprocess.call(argv)
    source, target = job
    depend = os.path.splitext(target)[0] + '.d'
    writes_depend = '-MMD' in args or '-MD' in args

    text = subprocess.run(preprocess_command(compiler, args), capture_output=True)
    if text.returncode != 0:
        return subprocess.call(argv)
    digest = hashlib.sha256()
    digest.update(identity.encode())
    digest.update('\0'.join(arg for index, arg in enumerate(args)
                            if arg != '-o' and (index == 0 or args[index - 1] != '-o')).encode())
    digest.update(b'\0')
    digest.update(text.stdout)
    key = digest.hexdigest()
    folder = os.path.join(CACHE, key[:2])
    cached = os.path.join(folder, key + '.o')
    cached_depend = os.path.join(folder, key + '.d')

    if os.path.isfile(cached) and (not writes_depend or os.path.isfile(cached_depend)):
        store(cached, target)
        if writes_depend:
            store(cached_depend, depend)
        return 0

    status = subprocess.call(argv)
    if status == 0 and os.path.isfile(target):
        os.makedirs(folder, exist_ok=True)
        if writes_depend and os.path.isfile(depend):
            store(depend, cached_depend)
        store(target, cached)
    return status


if __name__ == '__main__':
    sys.exit(main(sys.argv[1:]))
